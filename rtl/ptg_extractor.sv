module ptg_extractor
  import ptg_pkg::*;
#(
    parameter bit ORDER_SIDE      = 1'b1,
    parameter int NUM_ACCOUNTS    = DEFAULT_ACCOUNTS,
    parameter int NUM_INSTRUMENTS = DEFAULT_INSTRUMENTS
) (
    input logic                  clk,
    input logic                  rst_n,
          ptg_beat_if.sink       beat,
          ptg_frame_if.sink      frame,
          ptg_template_if.reader templates,
          ptg_session_if.reader  session,
          ptg_record_if.source   record
);

  localparam int CountWidth = $clog2(WINDOW_BYTES) + 1;
  localparam int StartToWindow = C_WINDOW - 1;
  localparam logic [BEAT_INDEX_WIDTH-1:0] WindowBeatLimit = BEAT_INDEX_WIDTH'(WINDOW_BEATS);

  typedef logic [CountWidth-1:0] count_t;

  function automatic logic [DATA_WIDTH-1:0] keep_mask(input logic [KEEP_WIDTH-1:0] keep);
    logic [DATA_WIDTH-1:0] mask;
    for (int lane = 0; lane < KEEP_WIDTH; lane++) begin
      mask[8*lane+:8] = {8{keep[lane]}};
    end
    return mask;
  endfunction

  // window capture, two buffers
  logic [DATA_WIDTH-1:0] window_slot[2][WINDOW_BEATS];
  count_t window_count[2];
  logic [SESSION_WIDTH-1:0] start_session[2];
  logic [TIME_WIDTH-1:0] start_time[2];
  logic start_bank[2];
  logic capture_buffer;
  logic capture_target;
  logic beat_in_window;

  assign capture_target = frame.start ? ~capture_buffer : capture_buffer;
  assign beat_in_window = beat.valid && beat.index < WindowBeatLimit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_buffer <= 1'b0;
    end else begin
      capture_buffer <= capture_target;
    end
  end

  // a start clears the whole buffer, so a start whose first beat was dropped leaves zeros
  always_ff @(posedge clk) begin
    if (frame.start) begin
      start_session[capture_target] <= frame.start_session;
      start_time[capture_target] <= frame.start_time;
      start_bank[capture_target] <= frame.start_bank;
      window_count[capture_target] <= '0;
      for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
        window_slot[capture_target][slot] <= '0;
      end
    end
    if (beat_in_window) begin
      window_slot[capture_target][beat.index[2:0]] <= beat.data & keep_mask(beat.keep);
      window_count[capture_target] <= count_t'({beat.index[2:0], 3'b000}) + count_t'($countones(
          beat.keep
      ));
    end
  end

  // extraction start
  logic go;
  logic read_buffer;
  logic read_target;
  logic start_bypass;
  logic start_bank_read;

  logic job_valid;
  logic job_bank;
  logic [SESSION_WIDTH-1:0] job_session;
  logic [TIME_WIDTH-1:0] job_time;

  if (ORDER_SIDE) begin : g_order_start
    logic [StartToWindow-1:0] start_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_delay <= '0;
      end else begin
        start_delay <= {start_delay[StartToWindow-2:0], frame.start};
      end
    end

    assign go = start_delay[StartToWindow-1];
  end else begin : g_report_start
    assign go = frame.done;
  end

  assign read_target = ~read_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_buffer <= 1'b0;
      job_valid   <= 1'b0;
    end else begin
      job_valid <= go;
      if (go) begin
        read_buffer <= read_target;
      end
    end
  end

  // a one-beat report can be done in the cycle it starts, so its context comes from the strobe
  assign start_bypass = frame.start && capture_target == read_target;
  assign start_bank_read = start_bypass ? frame.start_bank : start_bank[read_target];

  always_ff @(posedge clk) begin
    if (go) begin
      job_bank    <= start_bank_read;
      job_session <= start_bypass ? frame.start_session : start_session[read_target];
      job_time    <= start_bypass ? frame.start_time : start_time[read_target];
    end
  end

  // The template and session tables each get their own copy of the bank, and every window word
  // and the byte count their own copy of the buffer select. keep stops Yosys from merging them.
  logic template_bank;
  logic session_bank;
  logic [WINDOW_BEATS:0] read_copy;

  for (genvar copy = 0; copy < 2; copy++) begin : g_bank_copy
    logic bank_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (go) begin
        bank_q <= start_bank_read;
      end
    end

    if (copy == 0) begin : g_template
      assign template_bank = bank_q;
    end else begin : g_session
      assign session_bank = bank_q;
    end
  end

  for (genvar copy = 0; copy <= WINDOW_BEATS; copy++) begin : g_read_copy
    logic buffer_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (go) begin
        buffer_q <= read_target;
      end
    end

    assign read_copy[copy] = buffer_q;
  end

  logic [WINDOW_WIDTH-1:0] window;
  count_t window_bytes;

  always_comb begin
    for (int slot = 0; slot < WINDOW_BEATS; slot++) begin
      window[DATA_WIDTH*slot+:DATA_WIDTH] = window_slot[read_copy[slot]][slot];
    end
  end

  assign window_bytes    = window_count[read_copy[WINDOW_BEATS]];

  assign templates.bank  = template_bank;
  assign session.bank    = session_bank;
  assign session.session = job_session;

  // template match
  count_t probe_count;
  logic [LAYOUT_WIDTH-1:0] probe_layout;
  logic probe_enable;
  logic probe_session_parity_error;
  logic pick_valid;
  logic pick_matched;
  logic [TEMPLATE_INDEX_WIDTH-1:0] pick_index;
  template_t pick_template;
  logic pick_parity;
  logic [NUM_FIELDS-1:0][5:0] select_offset;

  ptg_extractor_match #(
      .ORDER_SIDE(ORDER_SIDE)
  ) u_match (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .job_valid                 (job_valid),
      .window                    (window),
      .window_bytes              (window_bytes),
      .template_entry            (templates.entry),
      .template_parity           (templates.parity),
      .session_entry             (session.entry),
      .session_parity            (session.parity),
      .probe_count               (probe_count),
      .probe_layout              (probe_layout),
      .probe_enable              (probe_enable),
      .probe_session_parity_error(probe_session_parity_error),
      .pick_valid                (pick_valid),
      .pick_matched              (pick_matched),
      .pick_index                (pick_index),
      .pick_template             (pick_template),
      .pick_parity               (pick_parity),
      .select_offset             (select_offset)
  );

  // field extraction, record and price scaling
  ptg_extractor_fields #(
      .ORDER_SIDE     (ORDER_SIDE),
      .NUM_ACCOUNTS   (NUM_ACCOUNTS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_fields (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .job_bank                  (job_bank),
      .job_session               (job_session),
      .job_time                  (job_time),
      .window                    (window),
      .frame                     (frame),
      .probe_session_parity_error(probe_session_parity_error),
      .probe_enable              (probe_enable),
      .probe_layout              (probe_layout),
      .probe_count               (probe_count),
      .pick_valid                (pick_valid),
      .pick_matched              (pick_matched),
      .pick_index                (pick_index),
      .pick_template             (pick_template),
      .pick_parity               (pick_parity),
      .select_offset             (select_offset),
      .record                    (record)
  );

endmodule
