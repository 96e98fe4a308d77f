module ptg_audit_chk
  import ptg_pkg::*;
#(
    parameter bit ENABLE  = 1'b1,
    parameter int DEPTH   = 8,
    parameter int RESERVE = 4,
    parameter int HOLD    = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  frame_start,
    input logic                  verdict_valid,
    input logic                  cancel_valid,
    input logic                  cancel_ready,
    input int                    cancel_room,
    // read only with the audit stream
    /* verilator lint_off UNUSEDSIGNAL */
    input int                    cancel_pending,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  m_tvalid,
    input logic                  m_tready,
    input logic [DATA_WIDTH-1:0] m_tdata,
    input logic [KEEP_WIDTH-1:0] m_tkeep,
    input logic                  m_tlast,
    input logic                  audit_ok
);

  // occupancy seen from the ports
  int   records;
  int   in_flight;
  int   beat;
  int   recent;
  logic handshake;
  logic cancel_push;

  assign handshake   = m_tvalid && m_tready;
  assign cancel_push = cancel_valid && cancel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records <= 0;
      in_flight <= 0;
      beat <= 0;
      recent <= 0;
    end else begin
      recent <= cancel_push ? HOLD : recent > 0 ? recent - 1 : 0;
      records   <= records + int'(verdict_valid) + int'(ENABLE && cancel_push)
          - int'(handshake && m_tlast);
      in_flight <= in_flight + int'(frame_start) - int'(verdict_valid);
      if (handshake) begin
        beat <= m_tlast ? 0 : beat + 1;
      end
    end
  end

  // stream handshake
  valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_tvalid, m_tready}));

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(
      {m_tdata, m_tkeep, m_tlast}
  ));

  valid_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid);

  payload_stable_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> $stable(
      {m_tdata, m_tkeep, m_tlast}
  ));

  cancel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cancel_valid, cancel_ready}));

  if (ENABLE) begin : g_audit
    // cycles since reset
    int reset_age;

    ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

    // record format
    keep_full :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> m_tkeep == '1);

    last_on_final_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid |-> m_tlast == (beat == AUDIT_BEATS - 1));

    reserved_bits_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_tvalid && beat == 0 |-> m_tdata[63:34] == '0 && m_tdata[15:14] == '0);

    // record types 0 and 1 only
    record_type_known :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && beat == 0 |-> !m_tdata[33]);

    // cancel records
    cancel_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) cancel_ready |-> !verdict_valid);

    cancel_keeps_spare_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel_push |-> records + in_flight + 2 <= DEPTH);

    // Every cancel was taken with room for its record, so a waiting record is written at once
    // unless an order verdict takes the cycle.
    cancel_record_written_at_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancel_valid && !verdict_valid |-> cancel_ready);

    room_follows_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 |-> cancel_room == $past(
        DEPTH - records - in_flight - int'(frame_start) - int'(cancel_push) - 2 > 0
        ? DEPTH - records - in_flight - int'(frame_start) - int'(cancel_push) - 2 : 0
    ));

    // records and credit
    record_has_verdict :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> records > 0);

    verdict_has_start :
    assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> in_flight > 0);

    records_cover_pipeline :
    assert property (@(posedge clk) disable iff (!rst_n) records + in_flight <= DEPTH);

    credit_follows_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 |-> audit_ok == ($past(
        DEPTH - records
    ) > $past(
        in_flight + (recent > 0 || cancel_valid ? RESERVE : 0)
    ) && $past(
        cancel_pending == 0 || DEPTH - records > in_flight + cancel_pending + 1
    ) && !$past(
        cancel_valid && !cancel_ready
    )));
  end else begin : g_no_audit
    stream_idle :
    assert property (@(posedge clk) !m_tvalid && !m_tlast && m_tdata == '0 && m_tkeep == '0);

    credit_always_given :
    assert property (@(posedge clk) audit_ok);

    cancel_records_dropped :
    assert property (@(posedge clk) cancel_ready && cancel_room == DEPTH);
  end

endmodule

bind ptg_audit ptg_audit_chk #(
    .ENABLE (ENABLE),
    .DEPTH  (RECORD_DEPTH),
    .RESERVE(CANCEL_RESERVE),
    .HOLD   (CANCEL_HOLD)
) u_ptg_audit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame.start),
    .verdict_valid(verdict.valid),
    .cancel_valid (cancel_record.valid),
    .cancel_ready (cancel_record.ready),
    .cancel_room  (int'(cancel_record.room)),
    .cancel_pending(int'(cancel_record.pending)),
    .m_tvalid     (m_tvalid),
    .m_tready     (m_tready),
    .m_tdata      (m_tdata),
    .m_tkeep      (m_tkeep),
    .m_tlast      (m_tlast),
    .audit_ok     (credit.audit_ok)
);
