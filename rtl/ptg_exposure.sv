module ptg_exposure
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS
) (
    input logic clk,
    input logic rst_n,

    ptg_record_if.sink   order_record,
    ptg_config_if.sink   config_in,
    ptg_check_if.sink    check,
    ptg_prefetch_if.sink prefetch,
    ptg_commit_if.unit   commit,
    ptg_book_if.sink     book,
    ptg_result_if.unit   result,
    ptg_table_if.owner   table_access,
    ptg_ctrl_if.unit     ctrl
);

  localparam int AccountIndexWidth = $clog2(NUM_ACCOUNTS);
  localparam int QuantityExcessWidth = OPEN_QUANTITY_WIDTH + 4;
  localparam int NotionalExcessWidth = NOTIONAL_WIDTH + 4;

  if (NUM_ACCOUNTS < 2 || NUM_ACCOUNTS > 2 ** ACCOUNT_ID_WIDTH
      || NUM_ACCOUNTS != 2 ** AccountIndexWidth) begin : g_bad_accounts
    $error("NUM_ACCOUNTS must be a power of two from 2 to 2^ACCOUNT_ID_WIDTH");
  end

  // slot payload: whether the operation uses the entry, and its side
  typedef struct packed {
    logic in_use;
    logic sell;
  } payload_t;

  // order keys in c14
  logic     order_uses;
  payload_t order_payload;
  payload_t report_payload;

  assign order_uses = order_record.matched
      && (order_record.kind == 3'(ORDER_NEW) || order_record.kind == 3'(ORDER_REPLACE))
      && order_record.present[FIELD_ACCOUNT] && order_record.account_in_range
      && order_record.present[FIELD_INSTRUMENT] && order_record.instrument_in_range;
  assign order_payload.in_use = order_uses;
  assign order_payload.sell = order_record.side != SIDE_BUY;
  assign report_payload.in_use = prefetch.found;
  assign report_payload.sell = prefetch.side != SIDE_BUY;

  // side limits of the two orders in flight, from c18 to C0
  logic [QUANTITY_WIDTH-1:0] limit_quantity[2];
  logic [NOTIONAL_WIDTH-1:0] limit_notional[2];
  logic                      limit_sell    [2];
  logic                      limit_tail;
  logic                      limit_head;
  logic                      order_c0;

  assign order_c0 = commit.c0 && commit.source == SOURCE_ORDER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_tail <= 1'b0;
      limit_head <= 1'b0;
    end else begin
      if (order_record.key_valid) begin
        limit_tail <= !limit_tail;
      end
      if (order_c0) begin
        limit_head <= !limit_head;
      end
    end
  end

  // the config of the order whose keys came 4 cycles ago, which is the newest slot
  always_ff @(posedge clk) begin
    if (order_record.key_valid) begin
      limit_sell[limit_tail] <= order_record.side != SIDE_BUY;
    end
    if (config_in.valid) begin
      if (limit_sell[!limit_tail]) begin
        limit_quantity[!limit_tail] <= config_in.account.open_quantity_limit_sell;
        limit_notional[!limit_tail] <= config_in.account.open_notional_limit_sell;
      end else begin
        limit_quantity[!limit_tail] <= config_in.account.open_quantity_limit_buy;
        limit_notional[!limit_tail] <= config_in.account.open_notional_limit_buy;
      end
    end
  end

  // entry store
  logic              [AccountIndexWidth-1:0]                             c0_address;
  payload_t                                                              c0_payload;
  logic              [                  0:0][ACCOUNT_EXPOSURE_WIDTH-1:0] c0_data;
  logic              [                  0:0]                             c0_bad;
  logic              [                  0:0][ACCOUNT_EXPOSURE_WIDTH-1:0] c0_merged_data;
  logic              [                  0:0]                             c0_merged_bad;
  logic                                                                  c0_merged;
  logic              [AccountIndexWidth-1:0]                             c1_address;
  logic                                                                  c1_write;
  account_exposure_t                                                     c1_data;
  logic                                                                  c1_bad;

  ptg_exposure_store #(
      .TABLE_ID     (TABLE_ACCOUNT_EXPOSURE),
      .WAYS         (1),
      .DEPTH        (NUM_ACCOUNTS),
      .ENTRY_WIDTH  (ACCOUNT_EXPOSURE_WIDTH),
      .TAG_WIDTH    (1),
      .PAYLOAD_WIDTH($bits(payload_t))
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit),
      .table_access   (table_access),
      .ctrl           (ctrl),
      .order_push     (order_record.key_valid),
      .order_read     (order_uses),
      .order_address  (order_record.account[AccountIndexWidth-1:0]),
      .order_tag      (1'b0),
      .order_payload  (order_payload),
      .report_push    (prefetch.valid),
      .report_read    (prefetch.found),
      .report_address (prefetch.account[AccountIndexWidth-1:0]),
      .report_tag     (1'b0),
      .report_payload (report_payload),
      .c0_address     (c0_address),
      // exposure entries carry no pair, so the tag compare is left unused
      /* verilator lint_off PINCONNECTEMPTY */
      .c0_tag         (),
      .c0_payload     (c0_payload),
      .c0_data        (c0_data),
      .c0_bad         (c0_bad),
      .c0_match       (),
      .c0_merged_data (c0_merged_data),
      .c0_merged_bad  (c0_merged_bad),
      .c0_merged_match(),
      /* verilator lint_on PINCONNECTEMPTY */
      .c0_merged      (c0_merged),
      .c1_address     (c1_address),
      .c1_tag         (1'b0),
      .c1_write       (c1_write),
      .c1_way         (1'b0),
      .c1_data        (c1_data),
      .c1_bad         (c1_bad),
      .c1_tag_kept    (1'b1)
  );

  // C0: the held entry or, when the pending candidate is applied in this cycle, the merged one.
  // Only multiplexers follow the late apply, and the arithmetic waits for C1.
  logic c0_in_use;

  assign c0_in_use = commit.source == SOURCE_ORDER
      ? c0_payload.in_use && !check.fail[int'(REASON_FRAMING)] : c0_payload.in_use;

  logic                                   c1_valid;
  source_e                                c1_source;
  logic                                   c1_in_use;
  logic                                   c1_sell;
  logic                                   c1_entry_bad;
  account_exposure_t                      c1_entry;
  logic              [QUANTITY_WIDTH-1:0] c1_limit_quantity;
  logic              [NOTIONAL_WIDTH-1:0] c1_limit_notional;
  logic                                   c1_host;
  account_exposure_t                      c1_host_data;
  logic                                   c1_host_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= commit.c0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.c0) begin
      c1_source <= commit.source;
      c1_in_use <= commit.source != SOURCE_HOST && c0_in_use;
      c1_sell <= c0_payload.sell;
      c1_entry_bad <= c0_merged ? c0_merged_bad[0] : c0_bad[0];
      c1_entry <= c0_merged ? c0_merged_data[0] : c0_data[0];
      c1_address <= commit.source == SOURCE_HOST
          ? table_access.index[AccountIndexWidth-1:0] : c0_address;
      c1_limit_quantity <= limit_quantity[limit_head];
      c1_limit_notional <= limit_notional[limit_head];
      c1_host <= commit.source == SOURCE_HOST && commit.host_table == TABLE_ACCOUNT_EXPOSURE;
      c1_host_data <= table_access.write_data[ACCOUNT_EXPOSURE_WIDTH-1:0];
      c1_host_bad <= table_access.inject;
    end
  end

  // C1: limit checks and the candidate entry
  logic [OPEN_QUANTITY_WIDTH-1:0] open_quantity;
  logic [NOTIONAL_WIDTH-1:0] open_notional;
  logic [OPEN_QUANTITY_WIDTH-1:0] new_open_quantity;
  logic [NOTIONAL_WIDTH-1:0] new_open_notional;
  logic [QuantityExcessWidth-1:0] quantity_excess;
  logic [NotionalExcessWidth-1:0] notional_excess;
  logic quantity_over;
  logic notional_over;
  logic order_in_use;
  account_exposure_t updated_entry;

  assign open_quantity = c1_sell ? c1_entry.open_quantity_sell : c1_entry.open_quantity_buy;
  assign open_notional = c1_sell ? c1_entry.open_notional_sell : c1_entry.open_notional_buy;

  // open - old + new, one carry-save step and one adder each
  assign new_open_quantity = open_quantity - OPEN_QUANTITY_WIDTH'(book.reserve_quantity_old)
      + OPEN_QUANTITY_WIDTH'(book.reserve_quantity_new);
  assign new_open_notional = open_notional - book.reserve_notional_old + book.reserve_notional_new;

  // open + new - old - limit - 1 is not negative exactly when the new open value passes the
  // limit. It is formed wide enough not to wrap, with a 4:2 carry-save step and one adder.
  assign quantity_excess = QuantityExcessWidth'(open_quantity)
      + QuantityExcessWidth'(book.reserve_quantity_new)
      - QuantityExcessWidth'(book.reserve_quantity_old) - QuantityExcessWidth'(c1_limit_quantity)
      - 1'b1;
  assign notional_excess = NotionalExcessWidth'(open_notional)
      + NotionalExcessWidth'(book.reserve_notional_new)
      - NotionalExcessWidth'(book.reserve_notional_old) - NotionalExcessWidth'(c1_limit_notional)
      - 1'b1;
  assign quantity_over = book.reserve_quantity_new > book.reserve_quantity_old
      && !quantity_excess[QuantityExcessWidth-1];
  assign notional_over = book.reserve_notional_new > book.reserve_notional_old
      && !notional_excess[NotionalExcessWidth-1];

  assign order_in_use = c1_source == SOURCE_ORDER && c1_in_use;

  always_comb begin
    updated_entry = c1_entry;
    if (c1_sell) begin
      updated_entry.open_quantity_sell = new_open_quantity;
      updated_entry.open_notional_sell = new_open_notional;
    end else begin
      updated_entry.open_quantity_buy = new_open_quantity;
      updated_entry.open_notional_buy = new_open_notional;
    end
  end

  // a candidate from a bad entry is never written, so that the bad parity stays visible
  assign c1_write = c1_host || (c1_in_use && book.effective && !c1_entry_bad);
  assign c1_data  = c1_host ? c1_host_data : updated_entry;
  assign c1_bad   = c1_host && c1_host_bad;

  // result in C0 + 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result.valid <= 1'b0;
    end else begin
      result.valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      result.source <= c1_source;
      result.fail <= '0;
      result.fail[int'(REASON_PARITY)] <= order_in_use && c1_entry_bad;
      result.fail[int'(REASON_EXPOSURE)] <= order_in_use && (quantity_over || notional_over);
      result.parity_error <= c1_in_use && c1_entry_bad;
      result.parity_table <= TABLE_ACCOUNT_EXPOSURE;
      result.parity_index <= TABLE_INDEX_WIDTH'(c1_address);
      result.kind <= '0;
      result.invalid <= 1'b0;
      result.unknown <= 1'b0;
      result.account <= '0;
    end
  end

endmodule
