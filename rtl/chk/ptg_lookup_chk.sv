module ptg_lookup_chk #(
    parameter int NUM_ACCOUNTS = 4096
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 key_valid,
    input logic                                 config_valid,
    input logic                                 order_issue,
    input logic                                 order_read,
    input logic                                 ports_ready,
    input logic                                 ref_valid,
    input logic                                 ref_ready,
    input logic                                 host_reference,
    input logic                                 request,
    input logic                                 ack,
    input logic [                          2:0] instrument_claim,
    input logic [                          3:0] account_claim,
    input logic [                          4:0] reference_claim,
    input logic                                 report_request,
    input logic [ptg_pkg::ACCOUNT_ID_WIDTH-1:0] report_account,
    input logic                                 report_pending,
    input logic                                 report_issue,
    input logic                                 report_response
);

  localparam int ConfigDelay = ptg_pkg::C_CONFIG - ptg_pkg::C_KEYS;
  localparam int AccessLimit = 64;
  localparam int IssueGap = 3;
  localparam int AgeLimit = ConfigDelay > IssueGap ? ConfigDelay : IssueGap;

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(AgeLimit)) u_reset_age (.clk, .rst_n, .age(reset_age));

  // config timing
  config_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> ##ConfigDelay config_valid);

  property config_has_key_p;
    @(posedge clk) disable iff (!rst_n) config_valid |-> reset_age >= ConfigDelay && $past(
        key_valid, ConfigDelay
    );
  endproperty

  config_has_key :
  assert property (config_has_key_p);

  order_read_has_key :
  assert property (@(posedge clk) disable iff (!rst_n) order_read |-> reset_age >= 1 && $past(
      key_valid
  ));

  // The deferred stream update and its forwarded word are held from one order read to the
  // third cycle after it, so order reads must be at least that far apart.
  logic [IssueGap-2:0] issue_history;

  always_ff @(posedge clk) issue_history <= {issue_history[IssueGap-3:0], order_issue};

  order_reads_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= IssueGap - 1 && order_issue |-> !(|issue_history));

  // reference-price port
  ref_ready_low_on_order_read :
  assert property (@(posedge clk) disable iff (!rst_n) order_read |-> !ref_ready);

  ref_ready_low_on_host :
  assert property (@(posedge clk) disable iff (!rst_n) host_reference |-> !ref_ready);

  ref_ready_low_until_ports_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ready |-> ports_ready);

  ref_ready_with_ports_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $rose(ports_ready) |-> ref_ready || order_read || host_reference);

  ref_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ref_ready);

  ref_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ref_valid, ref_ready}));

  // one user per RAM per cycle
  instrument_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(instrument_claim));

  account_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(account_claim));

  reference_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reference_claim));

  // report reads of the account config: a new request never meets one still waiting, and every
  // request is answered in order within the bound of the interface
  localparam int ReportReadLimit = 6;

  int report_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_outstanding <= 0;
    end else begin
      report_outstanding <= report_outstanding + int'(report_request) - int'(report_response);
    end
  end

  report_account_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_request |-> int'(report_account) < NUM_ACCOUNTS);

  report_request_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_request |-> !report_pending || report_issue);

  report_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) report_response |-> report_outstanding > 0);

  report_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_request |-> ##[1:ReportReadLimit] report_response);

  report_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_pending && !report_issue |=> report_issue);

  // host access handshake
  ack_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> request);

  access_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_age >= 1 && $rose(request) |-> ##[1:AccessLimit] ack);

endmodule

bind ptg_lookup ptg_lookup_chk #(
    .NUM_ACCOUNTS(NUM_ACCOUNTS)
) u_ptg_lookup_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .key_valid       (record.key_valid),
    .config_valid    (config_out.valid),
    .order_issue     (order_issue),
    .order_read      (order_read),
    .ports_ready     (status.ports_ready),
    .ref_valid       (s_ref_valid),
    .ref_ready       (s_ref_ready),
    .host_reference  (reference_claim[2]),
    .request         (table_access.request),
    .ack             (table_access.ack),
    .instrument_claim(instrument_claim),
    .account_claim   (account_claim),
    .reference_claim (reference_claim),
    .report_request  (account_read.request),
    .report_account  (account_read.account),
    .report_pending  (report_pending),
    .report_issue    (report_issue),
    .report_response (account_read.response)
);
