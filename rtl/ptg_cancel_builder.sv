module ptg_cancel_builder
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TIME_WIDTH-1:0] time_ns,

    ptg_cancel_order_if.builder    visit,
    ptg_cancel_layout_if.builder   layout,
    ptg_cancel_if.generator        cancel,
    ptg_cancel_record_if.generator record
);

  localparam int BUFFER_DEPTH = 4;
  localparam int RECORD_DEPTH = CANCEL_RECORD_DEPTH;
  localparam int BUFFER_POINTER_WIDTH = $clog2(BUFFER_DEPTH);
  localparam int BUFFER_COUNT_WIDTH = $clog2(BUFFER_DEPTH) + 1;
  localparam int RECORD_COUNT_WIDTH = $clog2(RECORD_DEPTH) + 1;

  localparam int LOOKUP_STAGES = CANCEL_LAYOUT_LATENCY + 1;

  // cycles from a take to its cancel at the buffer output
  localparam int BUILD_LATENCY = LOOKUP_STAGES + 5;

  // A cancel is taken only while at most BUFFER_DEPTH cancels are ahead of it, and each of those
  // leaves no earlier than it is due, so no cancel is taken more than 8 x BUFFER_DEPTH cycles
  // before it is due.
  localparam int DELAY_WIDTH = 8;
  localparam int LEAD_WIDTH = 32;
  localparam logic signed [LEAD_WIDTH-1:0] LEAD_FLOOR = -(2 ** (LEAD_WIDTH - 2));
  localparam logic signed [LEAD_WIDTH-1:0] LEAD_RESTART = BUILD_LATENCY;
  localparam logic signed [LEAD_WIDTH-1:0] LEAD_AFTER_TAKE = CANCEL_INTERVAL - 1;
  localparam logic signed [LEAD_WIDTH-1:0] LEAD_IDLE = -1;
  localparam logic [DELAY_WIDTH-1:0] DELAY_MAX = '1;

  localparam int BEAT_SELECT_WIDTH = $clog2(CANCEL_MAX_BEATS);
  localparam int FIELD_BYTE_WIDTH = $clog2(MAX_FIELD_BYTES);
  localparam int FIELD_SELECT_WIDTH = $clog2(NUM_FIELDS);
  localparam int POSITION_WIDTH = $clog2(WINDOW_BYTES);
  localparam logic [BYTE_COUNT_WIDTH-1:0] WINDOW_BYTE_COUNT =
      BYTE_COUNT_WIDTH'(unsigned'(WINDOW_BYTES));

  typedef struct packed {
    logic [SESSION_WIDTH-1:0]       session;
    logic [CLORDID_WIDTH-1:0]       clordid;
    logic [ACCOUNT_ID_WIDTH-1:0]    account;
    logic [INSTRUMENT_ID_WIDTH-1:0] instrument;
    side_e                          side;
    logic [QUANTITY_WIDTH-1:0]      quantity;
    logic signed [PRICE_WIDTH-1:0]  price;
    logic [TIME_WIDTH-1:0]          timestamp;
    logic [DELAY_WIDTH-1:0]         delay;
  } job_t;

  typedef struct packed {
    logic [SESSION_WIDTH-1:0]        session;
    logic [TEMPLATE_INDEX_WIDTH-1:0] template_index;
    logic [2:0]                      kind;
    logic [BYTE_COUNT_WIDTH-1:0]     byte_count;
    logic [CLORDID_WIDTH-1:0]        clordid;
    logic [ACCOUNT_ID_WIDTH-1:0]     account;
    logic [INSTRUMENT_ID_WIDTH-1:0]  instrument;
    logic [QUANTITY_WIDTH-1:0]       quantity;
    logic signed [PRICE_WIDTH-1:0]   price;
    logic [TIME_WIDTH-1:0]           timestamp;
  } cancel_record_t;

  typedef struct packed {
    logic [CANCEL_MAX_BEATS-1:0][DATA_WIDTH-1:0] data;
    logic [BEAT_SELECT_WIDTH-1:0]                last_beat;
    logic [KEEP_WIDTH-1:0]                       last_keep;
    logic [SESSION_WIDTH-1:0]                    session;
  } built_cancel_t;

  typedef logic [MAX_FIELD_BYTES-1:0][7:0] field_bytes_t;
  typedef logic [CANCEL_MAX_BEATS-1:0][DATA_WIDTH-1:0] cancel_words_t;

  function automatic logic [DELAY_WIDTH-1:0] count_down(logic [DELAY_WIDTH-1:0] delay);
    return (delay == '0) ? '0 : delay - 1'b1;
  endfunction

  logic                                 take;
  logic        [BUFFER_COUNT_WIDTH-1:0] buffer_count;
  logic        [RECORD_COUNT_WIDTH-1:0] record_count;
  logic        [BUFFER_COUNT_WIDTH-1:0] in_flight;
  logic        [RECORD_COUNT_WIDTH-1:0] record_pending;
  logic                                 build_done;

  // take and due time
  logic signed [        LEAD_WIDTH-1:0] lead;
  logic signed [        LEAD_WIDTH-1:0] lead_current;
  logic signed [        LEAD_WIDTH-1:0] lead_after_take;
  logic signed [        LEAD_WIDTH-1:0] lead_after_idle;
  logic        [       DELAY_WIDTH-1:0] take_delay;
  job_t                                 take_job;

  // A cancel is taken only when the buffer and the record fifo have room for it and every cancel
  // still in the pipeline, and the audit FIFO has room for its record beyond the records of the
  // cancels taken before it that are not yet written. The take is the build that CANCELS_GENERATED
  // counts, so no cancel is built while its record could not be written.
  assign record_pending = in_flight + record_count;
  assign record.pending = record_pending;
  assign visit.ready = rst_n && int'(buffer_count) + int'(in_flight) < BUFFER_DEPTH
      && int'(record_pending) < RECORD_DEPTH && int'(record_pending) < int'(record.room);
  assign take = visit.valid && visit.ready;

  // The due clock of a pass starts when its first cancel is built, so that first cancel is due as
  // soon as it reaches the buffer output. The walker needs a variable time after the pass start to
  // reach the first order in scope.
  logic first_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
    end else if (take) begin
      first_pending <= 1'b0;
    end else if (visit.pass_start) begin
      first_pending <= 1'b1;
    end
  end

  // Lead is the due cycle of the next cancel of the pass minus the current cycle. Both sums are
  // formed ahead of the take, which arrives late in the cycle.
  assign lead_current = visit.pass_start || first_pending ? LEAD_RESTART : lead;
  assign lead_after_take = lead_current + LEAD_AFTER_TAKE;
  assign lead_after_idle = (lead_current == LEAD_FLOOR) ? LEAD_FLOOR : lead_current + LEAD_IDLE;

  always_comb begin
    if (lead_current <= 0) begin
      take_delay = '0;
    end else if (lead_current > $signed(LEAD_WIDTH'(DELAY_MAX))) begin
      take_delay = DELAY_MAX;
    end else begin
      take_delay = DELAY_WIDTH'($unsigned(lead_current));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead <= '0;
    end else begin
      lead <= take ? lead_after_take : lead_after_idle;
    end
  end

  assign take_job = '{
          session: visit.order.session,
          clordid: visit.order.clordid,
          account: visit.order.account,
          instrument: visit.order.instrument,
          side: visit.order.side,
          quantity: visit.order.open_quantity,
          price: visit.order.price,
          timestamp: time_ns,
          delay: take_delay
      };

  // lookup
  logic [LOOKUP_STAGES-1:0] lookup_valid;
  job_t                     lookup_job   [LOOKUP_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= '0;
    end else begin
      lookup_valid <= {lookup_valid[LOOKUP_STAGES-2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    lookup_job[0] <= take_job;
    lookup_job[0].delay <= count_down(take_delay);
    for (int stage = 1; stage < LOOKUP_STAGES; stage++) begin
      lookup_job[stage] <= lookup_job[stage-1];
      lookup_job[stage].delay <= count_down(lookup_job[stage-1].delay);
    end
  end

  assign layout.request = lookup_valid[0];
  assign layout.session = lookup_job[0].session;

  // answer
  logic                                 answer_valid;
  job_t                                 answer_job;
  cancel_image_t                        answer_image;
  field_desc_t   [      NUM_FIELDS-1:0] answer_fields;
  logic          [                 2:0] answer_kind;
  logic          [                 7:0] answer_side_buy;
  logic          [                 7:0] answer_side_sell;
  logic          [                 7:0] answer_side_short;
  logic          [BYTE_COUNT_WIDTH-1:0] answer_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid <= 1'b0;
    end else begin
      answer_valid <= lookup_valid[LOOKUP_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    answer_job <= lookup_job[LOOKUP_STAGES-1];
    answer_job.delay <= count_down(lookup_job[LOOKUP_STAGES-1].delay);
    answer_image <= layout.image;
    answer_fields <= layout.cancel_template.fields;
    answer_kind <= layout.cancel_template.kind;
    answer_side_buy <= layout.cancel_template.side_buy;
    answer_side_sell <= layout.cancel_template.side_sell;
    answer_side_short <= layout.cancel_template.side_short;
  end

  // A LENGTH outside 1 to 64 is sent as 64 bytes, so the egress never sees an empty cancel.
  assign answer_bytes = (answer_image.length == '0 || answer_image.length > WINDOW_BYTE_COUNT)
      ? WINDOW_BYTE_COUNT : answer_image.length;

  // field bytes in wire order
  field_bytes_t [NUM_FIELDS-1:0] field_value;
  field_bytes_t [NUM_FIELDS-1:0] field_ordered;
  logic [7:0] side_code;

  always_comb begin
    case (answer_job.side)
      SIDE_BUY: side_code = answer_side_buy;
      SIDE_SELL: side_code = answer_side_sell;
      SIDE_SHORT: side_code = answer_side_short;
      default: side_code = '0;
    endcase
  end

  always_comb begin
    field_value = '0;
    field_value[FIELD_ACCOUNT] = field_bytes_t'(64'(answer_job.account));
    field_value[FIELD_INSTRUMENT] = field_bytes_t'(64'(answer_job.instrument));
    field_value[FIELD_CLORDID] = field_bytes_t'(answer_job.clordid);
    field_value[FIELD_SIDE] = field_bytes_t'(64'(side_code));
    field_value[FIELD_QUANTITY] = field_bytes_t'(64'(answer_job.quantity));
    field_value[FIELD_PRICE] = field_bytes_t'($unsigned(answer_job.price));
    field_value[FIELD_LENGTH] = field_bytes_t'(64'(answer_bytes));
  end

  always_comb begin
    for (int field = 0; field < NUM_FIELDS; field++) begin
      for (int j = 0; j < MAX_FIELD_BYTES; j++) begin
        if (answer_fields[field].big_endian) begin
          field_ordered[field][j] = field_value[field][
              answer_fields[field].width_m1 - FIELD_BYTE_WIDTH'(unsigned'(j))];
        end else begin
          field_ordered[field][j] = field_value[field][j];
        end
      end
    end
  end

  logic                                                          placed_valid;
  job_t                                                          placed_job;
  logic         [        WINDOW_WIDTH-1:0]                       placed_image;
  logic         [TEMPLATE_INDEX_WIDTH-1:0]                       placed_template_index;
  logic         [    BYTE_COUNT_WIDTH-1:0]                       placed_bytes;
  logic         [                     2:0]                       placed_kind;
  field_bytes_t [          NUM_FIELDS-1:0]                       placed_field;
  logic         [          NUM_FIELDS-1:0]                       placed_write;
  logic         [          NUM_FIELDS-1:0][  POSITION_WIDTH-1:0] placed_offset;
  logic         [          NUM_FIELDS-1:0][FIELD_BYTE_WIDTH-1:0] placed_width_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed_valid <= 1'b0;
    end else begin
      placed_valid <= answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    placed_job <= answer_job;
    placed_job.delay <= count_down(answer_job.delay);
    placed_image <= answer_image.image;
    placed_template_index <= answer_image.template_index;
    placed_bytes <= answer_bytes;
    placed_kind <= answer_kind;
    placed_field <= field_ordered;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      placed_write[field] <= answer_fields[field].present && field != int'(FIELD_LOCATE);
      placed_offset[field] <= answer_fields[field].offset;
      placed_width_m1[field] <= answer_fields[field].width_m1;
    end
  end

  // byte select per position, a later descriptor winning where fields overlap
  logic [WINDOW_BYTES-1:0]                         position_hit;
  logic [WINDOW_BYTES-1:0][FIELD_SELECT_WIDTH-1:0] position_field;
  logic [WINDOW_BYTES-1:0][  FIELD_BYTE_WIDTH-1:0] position_byte;
  logic [WINDOW_BYTES-1:0]                         position_kept;

  always_comb begin
    logic [POSITION_WIDTH-1:0] distance;
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      position_hit[position]   = 1'b0;
      position_field[position] = '0;
      position_byte[position]  = '0;
      for (int field = 0; field < NUM_FIELDS; field++) begin
        distance = POSITION_WIDTH'(unsigned'(position)) - placed_offset[field];
        if (placed_write[field] && POSITION_WIDTH'(unsigned'(position)) >= placed_offset[field]
            && distance <= POSITION_WIDTH'(placed_width_m1[field])) begin
          position_hit[position]   = 1'b1;
          position_field[position] = FIELD_SELECT_WIDTH'(unsigned'(field));
          position_byte[position]  = FIELD_BYTE_WIDTH'(distance);
        end
      end
      position_kept[position] = BYTE_COUNT_WIDTH'(unsigned'(position)) < placed_bytes;
    end
  end

  logic                                                            selected_valid;
  // The side has been turned into its code by now, so its bits stay unread here.
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                                                            selected_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [        WINDOW_WIDTH-1:0]                         selected_image;
  logic         [TEMPLATE_INDEX_WIDTH-1:0]                         selected_template_index;
  logic         [    BYTE_COUNT_WIDTH-1:0]                         selected_bytes;
  logic         [                     2:0]                         selected_kind;
  field_bytes_t [          NUM_FIELDS-1:0]                         selected_field;
  logic         [        WINDOW_BYTES-1:0]                         selected_hit;
  logic         [        WINDOW_BYTES-1:0][FIELD_SELECT_WIDTH-1:0] selected_source;
  logic         [        WINDOW_BYTES-1:0][  FIELD_BYTE_WIDTH-1:0] selected_byte;
  logic         [        WINDOW_BYTES-1:0]                         selected_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected_valid <= 1'b0;
    end else begin
      selected_valid <= placed_valid;
    end
  end

  always_ff @(posedge clk) begin
    selected_job <= placed_job;
    selected_job.delay <= count_down(placed_job.delay);
    selected_image <= placed_image;
    selected_template_index <= placed_template_index;
    selected_bytes <= placed_bytes;
    selected_kind <= placed_kind;
    selected_field <= placed_field;
    selected_hit <= position_hit;
    selected_source <= position_field;
    selected_byte <= position_byte;
    selected_kept <= position_kept;
  end

  // cancel bytes
  cancel_words_t cancel_words;

  always_comb begin
    for (int position = 0; position < WINDOW_BYTES; position++) begin
      if (!selected_kept[position]) begin
        cancel_words[position/BEAT_BYTES][8*(position%BEAT_BYTES)+:8] = '0;
      end else if (selected_hit[position]) begin
        cancel_words[position/BEAT_BYTES][8*(position%BEAT_BYTES)+:8] =
            selected_field[selected_source[position]][selected_byte[position]];
      end else begin
        cancel_words[position/BEAT_BYTES][8*(position%BEAT_BYTES)+:8] =
            selected_image[8*position+:8];
      end
    end
  end

  built_cancel_t                       built;
  cancel_record_t                      built_record;
  logic           [   DELAY_WIDTH-1:0] built_delay;
  logic           [POSITION_WIDTH-1:0] bytes_minus_one;

  assign bytes_minus_one = POSITION_WIDTH'(selected_bytes - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_done <= 1'b0;
    end else begin
      build_done <= selected_valid;
    end
  end

  always_ff @(posedge clk) begin
    built.data <= cancel_words;
    built.last_beat <= bytes_minus_one[3+:BEAT_SELECT_WIDTH];
    built.last_keep <= KEEP_WIDTH'((16'd2 << bytes_minus_one[2:0]) - 16'd1);
    built.session <= selected_job.session;
    built_delay <= count_down(selected_job.delay);
    built_record <= '{
        session: selected_job.session,
        template_index: selected_template_index,
        kind: selected_kind,
        byte_count: selected_bytes,
        clordid: selected_job.clordid,
        account: selected_job.account,
        instrument: selected_job.instrument,
        quantity: selected_job.quantity,
        price: selected_job.price,
        timestamp: selected_job.timestamp
    };
  end

  // cancels taken and not yet in the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (take && !build_done) begin
      in_flight <= in_flight + 1'b1;
    end else if (build_done && !take) begin
      in_flight <= in_flight - 1'b1;
    end
  end

  // cancel buffer
  built_cancel_t                            buffer       [BUFFER_DEPTH];
  logic          [         DELAY_WIDTH-1:0] buffer_delay [BUFFER_DEPTH];
  logic          [BUFFER_POINTER_WIDTH-1:0] write_slot;
  logic          [BUFFER_POINTER_WIDTH-1:0] read_slot;
  logic          [   BEAT_SELECT_WIDTH-1:0] beat;
  logic                                     beat_taken;
  logic                                     cancel_taken;
  built_cancel_t                            head;

  assign head = buffer[read_slot];
  assign beat_taken = cancel.valid && cancel.ready;
  assign cancel_taken = beat_taken && cancel.last;

  always_ff @(posedge clk) begin
    if (build_done) begin
      buffer[write_slot] <= built;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BUFFER_DEPTH; slot++) begin
      if (build_done && write_slot == BUFFER_POINTER_WIDTH'(unsigned'(slot))) begin
        buffer_delay[slot] <= count_down(built_delay);
      end else begin
        buffer_delay[slot] <= count_down(buffer_delay[slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
      read_slot <= '0;
      buffer_count <= '0;
      beat <= '0;
    end else begin
      if (build_done) begin
        write_slot <= write_slot + 1'b1;
      end
      if (cancel_taken) begin
        read_slot <= read_slot + 1'b1;
        beat <= '0;
      end else if (beat_taken) begin
        beat <= beat + 1'b1;
      end
      if (build_done && !cancel_taken) begin
        buffer_count <= buffer_count + 1'b1;
      end else if (cancel_taken && !build_done) begin
        buffer_count <= buffer_count - 1'b1;
      end
    end
  end

  assign cancel.valid = rst_n && buffer_count != '0;
  assign cancel.data = head.data[beat];
  assign cancel.last = beat == head.last_beat;
  assign cancel.keep = cancel.last ? head.last_keep : '1;
  assign cancel.session = head.session;
  assign cancel.due = buffer_delay[read_slot] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel.waiting_beats <= '0;
    end else begin
      cancel.waiting_beats <= cancel.waiting_beats
          + (build_done ? WAITING_BEATS_WIDTH'(built.last_beat) + 1'b1 : '0)
          - WAITING_BEATS_WIDTH'(beat_taken);
    end
  end

  // audit records
  cancel_record_t record_head;
  logic           record_empty;

  ptg_fifo #(
      .WIDTH($bits(cancel_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (build_done),
      .push_data(built_record),
      // The take rule keeps the fifo from filling, and its checker flags a push when full.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (record.valid && record.ready),
      .pop_data (record_head),
      .empty    (record_empty),
      .count    (record_count)
  );

  assign record.valid = rst_n && !record_empty;
  assign record.session = record_head.session;
  assign record.template_index = record_head.template_index;
  assign record.kind = record_head.kind;
  assign record.byte_count = record_head.byte_count;
  assign record.clordid = record_head.clordid;
  assign record.account = record_head.account;
  assign record.instrument = record_head.instrument;
  assign record.quantity = record_head.quantity;
  assign record.price = record_head.price;
  assign record.timestamp = record_head.timestamp;

endmodule
