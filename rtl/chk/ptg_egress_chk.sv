module ptg_egress_chk
  import ptg_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     held_valid,
    input logic                     held_sop,
    input logic                     verdict_valid,
    input logic                     verdict_release,
    input logic                     m_tvalid,
    input logic                     m_tready,
    input logic [   DATA_WIDTH-1:0] m_tdata,
    input logic [   KEEP_WIDTH-1:0] m_tkeep,
    input logic                     m_tlast,
    input logic [SESSION_WIDTH-1:0] m_tuser,
    input logic                     fifo_empty,
    input logic                     egress_ok
);

  localparam int VERDICT_TO_SOP = HOLD_CYCLES - C_VERDICT;

  // rst_n at the last edges
  logic [VERDICT_TO_SOP-1:0] reset_history;

  always_ff @(posedge clk) reset_history <= {reset_history[VERDICT_TO_SOP-2:0], rst_n};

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

  keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tlast |-> m_tkeep == '1);

  // verdicts line up with held messages
  first_beat_has_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && held_sop |-> &reset_history && $past(
      verdict_valid, VERDICT_TO_SOP
  ));

  released_message_is_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_release |-> ##VERDICT_TO_SOP held_valid && held_sop);

  // credit
  credit_is_fifo_empty :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ok == fifo_empty);

endmodule

bind ptg_egress ptg_egress_chk u_ptg_egress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .held_valid     (held.valid),
    .held_sop       (held.sop),
    .verdict_valid  (verdict.valid),
    .verdict_release(verdict.release_message),
    .m_tvalid       (m_tvalid),
    .m_tready       (m_tready),
    .m_tdata        (m_tdata),
    .m_tkeep        (m_tkeep),
    .m_tlast        (m_tlast),
    .m_tuser        (m_tuser),
    .fifo_empty     (fifo_empty),
    .egress_ok      (credit.egress_ok)
);
