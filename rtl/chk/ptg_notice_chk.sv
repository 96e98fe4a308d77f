module ptg_notice_chk
  import ptg_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     frame_start,
    input logic                     verdict_valid,
    input logic                     verdict_release,
    input logic                     m_tvalid,
    input logic                     m_tready,
    input logic [   DATA_WIDTH-1:0] m_tdata,
    input logic [   KEEP_WIDTH-1:0] m_tkeep,
    input logic                     m_tlast,
    input logic [SESSION_WIDTH-1:0] m_tuser,
    input logic                     notice_ok
);

  // occupancy seen from the ports
  int   records;
  int   in_flight;
  int   beat;
  logic handshake;
  logic record_push;

  assign handshake   = m_tvalid && m_tready;
  assign record_push = verdict_valid && !verdict_release;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records <= 0;
      in_flight <= 0;
      beat <= 0;
    end else begin
      records   <= records + int'(record_push) - int'(handshake && m_tlast);
      in_flight <= in_flight + int'(frame_start) - int'(verdict_valid);
      if (handshake) begin
        beat <= m_tlast ? 0 : beat + 1;
      end
    end
  end

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // stream handshake
  valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_tvalid, m_tready}));

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  valid_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid);

  payload_stable_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> $stable(
      {m_tdata, m_tkeep, m_tlast, m_tuser}
  ));

  // notice format
  keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> m_tkeep == '1);

  last_on_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> m_tlast == (beat == NOTICE_BEATS - 1));

  session_in_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && beat == 0 |-> m_tdata[13:8] == m_tuser && m_tdata[63:32] == '0
      && m_tdata[15:14] == '0 && m_tdata[7:0] != REASON_NONE);

  // records and credit
  notice_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> records > 0);

  verdict_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> in_flight > 0);

  records_cover_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) records + in_flight <= DEPTH);

  credit_follows_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 |-> notice_ok == ($past(
      DEPTH - records
  ) > $past(
      in_flight
  )));

endmodule

bind ptg_notice ptg_notice_chk #(
    .DEPTH(RECORD_DEPTH)
) u_ptg_notice_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_start    (frame.start),
    .verdict_valid  (verdict.valid),
    .verdict_release(verdict.release_message),
    .m_tvalid       (m_tvalid),
    .m_tready       (m_tready),
    .m_tdata        (m_tdata),
    .m_tkeep        (m_tkeep),
    .m_tlast        (m_tlast),
    .m_tuser        (m_tuser),
    .notice_ok      (credit.notice_ok)
);
