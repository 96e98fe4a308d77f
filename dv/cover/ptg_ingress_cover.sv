module ptg_ingress_cover
  import ptg_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     order_valid,
    input logic                     order_ready,
    input logic [   KEEP_WIDTH-1:0] order_keep,
    input logic                     order_last,
    input logic [SESSION_WIDTH-1:0] order_user,
    input logic                     report_valid,
    input logic                     report_ready,
    input logic                     report_last,
    input logic                     ref_valid,
    input logic                     ref_ready,
    input logic                     ports_ready,
    input logic                     egress_ok,
    input logic                     notice_ok,
    input logic                     audit_ok
);

  localparam int MAX_BEATS = MAX_MSG_BYTES / BEAT_BYTES;

  // position inside the current order message
  logic                     order_open;
  logic [              4:0] order_beats;
  logic [SESSION_WIDTH-1:0] order_session;
  logic                     report_open;
  logic                     order_take;
  logic                     report_take;
  logic                     keep_contiguous;

  assign order_take = order_valid && order_ready;
  assign report_take = report_valid && report_ready;
  assign keep_contiguous = order_keep != '0 && ((order_keep + 1'b1) & order_keep) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_open  <= 1'b0;
      order_beats <= '0;
      report_open <= 1'b0;
    end else begin
      if (order_take) begin
        order_open  <= !order_last;
        order_beats <= order_last ? '0 : order_beats + 1'b1;
        if (!order_open) begin
          order_session <= order_user;
        end
      end
      if (report_take) begin
        report_open <= !report_last;
      end
    end
  end

  // flow control at a message boundary
  order_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      ports_ready && !order_open && order_valid && !order_ready);

  held_for_egress :
  cover property (@(posedge clk) disable iff (!rst_n)
      ports_ready && !order_open && order_valid && !order_ready && !egress_ok);

  held_for_notice :
  cover property (@(posedge clk) disable iff (!rst_n)
      ports_ready && !order_open && order_valid && !order_ready && !notice_ok);

  held_for_audit :
  cover property (@(posedge clk) disable iff (!rst_n)
      ports_ready && !order_open && order_valid && !order_ready && !audit_ok);

  short_message_spacing :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_take && order_last && !order_open ##1 (order_valid && !order_ready));

  longest_message :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_take && order_last && order_beats == 5'(MAX_BEATS - 1));

  // framing faults
  fault_gap :
  cover property (@(posedge clk) disable iff (!rst_n) order_open && !order_valid);

  fault_session_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_open && order_take && order_user != order_session);

  fault_too_long :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_take && !order_last && order_beats == 5'(MAX_BEATS - 1));

  fault_partial_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_take && !order_last && order_keep != '1);

  fault_last_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_take && order_last && !keep_contiguous);

  // reports and reference prices
  report_gap :
  cover property (@(posedge clk) disable iff (!rst_n) report_open && !report_valid);

  report_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      ports_ready && !report_open && report_valid && !report_ready);

  reference_held :
  cover property (@(posedge clk) disable iff (!rst_n) ports_ready && ref_valid && !ref_ready);

endmodule

bind ptg_gate ptg_ingress_cover u_ingress_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .order_valid (s_order_tvalid),
    .order_ready (s_order_tready),
    .order_keep  (s_order_tkeep),
    .order_last  (s_order_tlast),
    .order_user  (s_order_tuser),
    .report_valid(s_report_tvalid),
    .report_ready(s_report_tready),
    .report_last (s_report_tlast),
    .ref_valid   (s_ref_valid),
    .ref_ready   (s_ref_ready),
    .ports_ready (status.ports_ready),
    .egress_ok   (credit.egress_ok),
    .notice_ok   (credit.notice_ok),
    .audit_ok    (credit.audit_ok)
);
