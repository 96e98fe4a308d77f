module ptg_cancel_layout_read
  import ptg_pkg::*;
  import ptg_table_layout_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_bank,

    // flop tables, row {bank, index}
    input logic [ 2*NUM_SESSIONS-1:0][SESSION_CONFIG_WIDTH-1:0] session_entries,
    input logic [ 2*NUM_SESSIONS-1:0]                           session_parity,
    input logic [  2*NUM_LAYOUTS-1:0][  CANCEL_IMAGE_WIDTH-1:0] image_entries,
    input logic [  2*NUM_LAYOUTS-1:0]                           image_parity,
    input logic [2*NUM_TEMPLATES-1:0][      TEMPLATE_WIDTH-1:0] template_entries,
    input logic [2*NUM_TEMPLATES-1:0]                           template_parity,

    ptg_cancel_layout_if.control cancel_layout,

    // one parity event per read, with the bad entry of lowest table number
    output logic                           parity_event,
    output table_e                         parity_table,
    output logic   [TABLE_INDEX_WIDTH-1:0] parity_index
);

  localparam int FanoutLimit = SELECT_FANOUT;

  localparam int SessionRows = 2 * NUM_SESSIONS;
  localparam int SessionChunks = (SESSION_CONFIG_WIDTH + FanoutLimit - 1) / FanoutLimit;
  localparam int ImageRows = 2 * NUM_LAYOUTS;
  localparam int ImageChunks = (CANCEL_IMAGE_WIDTH + FanoutLimit - 1) / FanoutLimit;
  localparam int TemplateRows = 2 * NUM_TEMPLATES;
  localparam int TemplateChunks = (TEMPLATE_WIDTH + FanoutLimit - 1) / FanoutLimit;

  // stage 1: one-hot session row of the active bank
  logic [SessionRows-1:0] session_hit;
  logic [SessionChunks-1:0][SessionRows-1:0] session_select_q;
  logic [1:0] bank_q;
  logic request_1_q;
  logic [SESSION_WIDTH-1:0] session_1_q;

  always_comb begin
    for (int row = 0; row < SessionRows; row++) begin
      session_hit[row] = cancel_layout.request
          && {active_bank, cancel_layout.session} == (SESSION_WIDTH + 1)'(unsigned'(row));
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_1_q      <= 1'b0;
      session_select_q <= '0;
    end else begin
      request_1_q <= cancel_layout.request;
      for (int chunk = 0; chunk < SessionChunks; chunk++) begin
        session_select_q[chunk] <= session_hit;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    bank_q      <= {2{active_bank}};
    session_1_q <= cancel_layout.session;
  end

  // stage 2: the session entry, its layout and that layout's cancel template index
  session_config_t session_read;
  logic session_read_parity;
  logic [LAYOUT_WIDTH-1:0] layout_read;
  logic [TEMPLATE_INDEX_WIDTH-1:0] template_read;
  logic [ImageRows-1:0] image_hit;
  logic [TemplateRows-1:0] template_hit;

  always_comb begin
    logic [SESSION_CONFIG_WIDTH-1:0] bits;
    bits = '0;
    session_read_parity = 1'b0;
    for (int row = 0; row < SessionRows; row++) begin
      logic [SELECT_CHUNKS-1:0] column;
      column = '0;
      for (int chunk = 0; chunk < SessionChunks; chunk++) begin
        column[chunk] = session_select_q[chunk][row];
      end
      bits |= session_entries[row] & SESSION_CONFIG_WIDTH'(select_mask(column));
      session_read_parity |= session_select_q[0][row] && session_parity[row];
    end
    session_read = session_config_t'(bits);
  end

  // the template index is the top field of a cancel image entry
  assign layout_read = session_read.layout;
  assign template_read = image_entries[{
    bank_q[0], layout_read
  }][CANCEL_IMAGE_WIDTH-1-:TEMPLATE_INDEX_WIDTH];

  always_comb begin
    for (int row = 0; row < ImageRows; row++) begin
      image_hit[row] = request_1_q
          && {bank_q[1], layout_read} == (LAYOUT_WIDTH + 1)'(unsigned'(row));
    end
    for (int row = 0; row < TemplateRows; row++) begin
      template_hit[row] = request_1_q
          && {bank_q[1], template_read} == (TEMPLATE_INDEX_WIDTH + 1)'(unsigned'(row));
    end
  end

  logic request_2_q;
  logic [ImageChunks-1:0][ImageRows-1:0] image_select_q;
  logic [TemplateChunks-1:0][TemplateRows-1:0] template_select_q;
  session_config_t session_2_q;
  logic session_parity_2_q;
  logic [SESSION_WIDTH-1:0] session_index_2_q;
  logic [LAYOUT_WIDTH-1:0] layout_2_q;
  logic [TEMPLATE_INDEX_WIDTH-1:0] template_index_2_q;

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_2_q       <= 1'b0;
      image_select_q    <= '0;
      template_select_q <= '0;
    end else begin
      request_2_q <= request_1_q;
      for (int chunk = 0; chunk < ImageChunks; chunk++) begin
        image_select_q[chunk] <= image_hit;
      end
      for (int chunk = 0; chunk < TemplateChunks; chunk++) begin
        template_select_q[chunk] <= template_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    session_2_q        <= session_read;
    session_parity_2_q <= session_read_parity;
    session_index_2_q  <= session_1_q;
    layout_2_q         <= layout_read;
    template_index_2_q <= template_read;
  end

  // stage 3: the image and the template, and the check of the session entry
  logic [CANCEL_IMAGE_WIDTH-1:0] image_read;
  logic image_read_parity;
  logic [TEMPLATE_WIDTH-1:0] template_bits;
  logic template_read_parity;

  always_comb begin
    image_read = '0;
    image_read_parity = 1'b0;
    for (int row = 0; row < ImageRows; row++) begin
      logic [SELECT_CHUNKS-1:0] column;
      column = '0;
      for (int chunk = 0; chunk < ImageChunks; chunk++) begin
        column[chunk] = image_select_q[chunk][row];
      end
      image_read |= image_entries[row] & CANCEL_IMAGE_WIDTH'(select_mask(column));
      image_read_parity |= image_select_q[0][row] && image_parity[row];
    end
    template_bits = '0;
    template_read_parity = 1'b0;
    for (int row = 0; row < TemplateRows; row++) begin
      logic [SELECT_CHUNKS-1:0] column;
      column = '0;
      for (int chunk = 0; chunk < TemplateChunks; chunk++) begin
        column[chunk] = template_select_q[chunk][row];
      end
      template_bits |= template_entries[row] & TEMPLATE_WIDTH'(select_mask(column));
      template_read_parity |= template_select_q[0][row] && template_parity[row];
    end
  end

  logic response_q;
  logic [LAYOUT_WIDTH-1:0] layout_q;
  cancel_image_t image_q;
  template_t template_q;
  logic image_parity_q;
  logic template_parity_q;
  logic session_bad_q;
  logic [SESSION_WIDTH-1:0] session_index_q;
  logic [TEMPLATE_INDEX_WIDTH-1:0] template_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
    end else begin
      response_q <= request_2_q;
    end
  end

  always_ff @(posedge clk) begin
    layout_q          <= layout_2_q;
    image_q           <= cancel_image_t'(image_read);
    template_q        <= template_t'(template_bits);
    image_parity_q    <= image_read_parity;
    template_parity_q <= template_read_parity;
    session_bad_q     <= (^session_2_q) != session_parity_2_q;
    session_index_q   <= session_index_2_q;
    template_index_q  <= template_index_2_q;
  end

  assign cancel_layout.response        = response_q;
  assign cancel_layout.layout          = layout_q;
  assign cancel_layout.image           = image_q;
  assign cancel_layout.cancel_template = template_q;

  // stage 4: one parity event per read, with the bad entry of lowest table number
  logic template_bad;
  logic image_bad;
  logic event_q;
  table_e event_table_q;
  logic [TABLE_INDEX_WIDTH-1:0] event_index_q;

  assign template_bad = (^template_q) != template_parity_q;
  assign image_bad = (^image_q) != image_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q       <= 1'b0;
      event_table_q <= TABLE_ORDER_TEMPLATE;
      event_index_q <= '0;
    end else begin
      event_q <= response_q && (template_bad || session_bad_q || image_bad);
      if (template_bad) begin
        event_table_q <= TABLE_ORDER_TEMPLATE;
        event_index_q <= TABLE_INDEX_WIDTH'(template_index_q);
      end else if (session_bad_q) begin
        event_table_q <= TABLE_SESSION_CONFIG;
        event_index_q <= TABLE_INDEX_WIDTH'(session_index_q);
      end else begin
        event_table_q <= TABLE_CANCEL_IMAGE;
        event_index_q <= TABLE_INDEX_WIDTH'(layout_q);
      end
    end
  end

  assign parity_event = event_q;
  assign parity_table = event_table_q;
  assign parity_index = event_index_q;

endmodule
