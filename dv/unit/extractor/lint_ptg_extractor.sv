module lint_ptg_extractor
  import ptg_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   beat_valid         [2],
    input  logic                                   beat_sop           [2],
    input  logic                                   beat_last          [2],
    input  logic            [      DATA_WIDTH-1:0] beat_data          [2],
    input  logic            [      KEEP_WIDTH-1:0] beat_keep          [2],
    input  logic            [BEAT_INDEX_WIDTH-1:0] beat_index         [2],
    input  logic            [   SESSION_WIDTH-1:0] beat_session       [2],
    input  logic                                   frame_start        [2],
    input  logic            [   SESSION_WIDTH-1:0] frame_start_session[2],
    input  logic            [      TIME_WIDTH-1:0] frame_start_time   [2],
    input  logic                                   frame_start_bank   [2],
    input  logic                                   frame_done         [2],
    input  logic            [BYTE_COUNT_WIDTH-1:0] frame_byte_count   [2],
    input  logic                                   frame_fault        [2],
    input  template_t       [   NUM_TEMPLATES-1:0] template_entry     [2],
    input  logic            [   NUM_TEMPLATES-1:0] template_parity    [2],
    input  session_config_t                        session_entry      [2],
    input  logic                                   session_parity     [2],
    output logic                                   template_bank      [2],
    output logic                                   session_bank       [2],
    output logic            [   SESSION_WIDTH-1:0] session_session    [2],
    output logic            [               511:0] record_bits        [2],
    output logic                                   beat_last_seen     [2],
    output logic            [   SESSION_WIDTH-1:0] beat_session_seen  [2]
);

  ptg_beat_if beat[2] ();
  ptg_frame_if frame[2] ();
  ptg_template_if templates[2] ();
  ptg_session_if session_port[2] ();
  ptg_record_if record[2] ();

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign beat[side].valid = beat_valid[side];
    assign beat[side].sop = beat_sop[side];
    assign beat[side].last = beat_last[side];
    assign beat[side].data = beat_data[side];
    assign beat[side].keep = beat_keep[side];
    assign beat[side].index = beat_index[side];
    assign beat[side].session = beat_session[side];
    assign frame[side].start = frame_start[side];
    assign frame[side].start_session = frame_start_session[side];
    assign frame[side].start_time = frame_start_time[side];
    assign frame[side].start_bank = frame_start_bank[side];
    assign frame[side].done = frame_done[side];
    assign frame[side].byte_count = frame_byte_count[side];
    assign frame[side].fault = frame_fault[side];
    assign templates[side].entry = template_entry[side];
    assign templates[side].parity = template_parity[side];
    assign session_port[side].entry = session_entry[side];
    assign session_port[side].parity = session_parity[side];
    assign beat_last_seen[side] = beat[side].last;
    assign beat_session_seen[side] = beat[side].session;
    assign template_bank[side] = templates[side].bank;
    assign session_bank[side] = session_port[side].bank;
    assign session_session[side] = session_port[side].session;
    assign record_bits[side] = 512'({
      record[side].key_valid,
      record[side].session,
      record[side].timestamp,
      record[side].bank,
      record[side].matched,
      record[side].template_index,
      record[side].kind,
      record[side].template_parity_error,
      record[side].session_parity_error,
      record[side].session_enable,
      record[side].layout,
      record[side].truncated,
      record[side].min_length,
      record[side].max_length,
      record[side].length_present,
      record[side].length_value,
      record[side].present,
      record[side].account,
      record[side].account_in_range,
      record[side].instrument,
      record[side].instrument_in_range,
      record[side].clordid,
      record[side].side,
      record[side].side_valid,
      record[side].quantity,
      record[side].quantity_valid,
      record[side].locate,
      record[side].price_valid,
      record[side].price,
      record[side].price_saturated,
      record[side].report_invalid
    });
  end

  ptg_extractor #(
      .ORDER_SIDE     (1'b1),
      .NUM_ACCOUNTS   (DEFAULT_ACCOUNTS),
      .NUM_INSTRUMENTS(DEFAULT_INSTRUMENTS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (beat[1]),
      .frame    (frame[1]),
      .templates(templates[1]),
      .session  (session_port[1]),
      .record   (record[1])
  );

  ptg_extractor #(
      .ORDER_SIDE     (1'b0),
      .NUM_ACCOUNTS   (DEFAULT_ACCOUNTS),
      .NUM_INSTRUMENTS(DEFAULT_INSTRUMENTS)
  ) u_report (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat     (beat[0]),
      .frame    (frame[0]),
      .templates(templates[0]),
      .session  (session_port[0]),
      .record   (record[0])
  );

endmodule
