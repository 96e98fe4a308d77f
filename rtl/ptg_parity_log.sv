module ptg_parity_log
  import ptg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host registers
    input  logic                           counter_clear,
    input  logic                           log_write,
    input  logic                           inject_write,
    input  logic   [                  4:0] inject_write_table,
    input  logic                           inject_write_arm,
    output logic   [                 31:0] parity_count,
    output logic                           log_valid,
    output table_e                         log_table,
    output logic   [TABLE_INDEX_WIDTH-1:0] log_index,
    output logic                           first_unlogged,

    // injection
    output logic       inject_arm,
    output logic [4:0] inject_table,
    input  logic       inject_taken,

    // event sources
          ptg_parity_if.sink                         order_parity,
          ptg_parity_if.sink                         report_parity,
          ptg_parity_if.sink                         list_parity,
          ptg_parity_if.sink                         free_parity,
          ptg_record_if.sink                         report_record,
    input logic                                      cancel_parity_event,
    input table_e                                    cancel_parity_table,
    input logic              [TABLE_INDEX_WIDTH-1:0] cancel_parity_index,
    input logic                                      host_parity_event,
    input table_e                                    host_parity_table,
    input logic              [TABLE_INDEX_WIDTH-1:0] host_parity_index
);

  // report fields are taken with the keys and used when the report's price is valid
  logic [TEMPLATE_INDEX_WIDTH-1:0] report_template_index;
  logic [SESSION_WIDTH-1:0] report_session_id;
  logic report_template_parity_error;
  logic report_session_parity_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_template_index        <= '0;
      report_session_id            <= '0;
      report_template_parity_error <= 1'b0;
      report_session_parity_error  <= 1'b0;
    end else if (report_record.key_valid) begin
      report_template_index        <= report_record.template_index;
      report_session_id            <= report_record.session;
      report_template_parity_error <= report_record.template_parity_error;
      report_session_parity_error  <= report_record.session_parity_error;
    end else if (report_record.price_valid) begin
      report_template_parity_error <= 1'b0;
      report_session_parity_error  <= 1'b0;
    end
  end

  // events, logged in this order: order, report template or session, report state entry, list
  // maintenance, free list, cancel layout, host read
  logic order_parity_hit;
  logic report_parity_hit;
  logic state_parity_hit;
  logic list_parity_hit;
  logic free_parity_hit;
  logic cancel_parity_hit;
  logic first_valid;
  table_e first_table;
  logic [TABLE_INDEX_WIDTH-1:0] first_index;

  assign order_parity_hit = order_parity.event_valid;
  assign report_parity_hit = report_record.price_valid
      && (report_template_parity_error || report_session_parity_error);
  assign state_parity_hit = report_parity.event_valid;
  assign list_parity_hit = list_parity.event_valid;
  assign free_parity_hit = free_parity.event_valid;
  assign cancel_parity_hit = cancel_parity_event;

  always_comb begin
    first_valid = 1'b1;
    first_table = host_parity_table;
    first_index = host_parity_index;
    if (order_parity_hit) begin
      first_table = order_parity.table_id;
      first_index = order_parity.index;
    end else if (report_parity_hit) begin
      first_table = report_template_parity_error ? TABLE_REPORT_TEMPLATE : TABLE_SESSION_CONFIG;
      first_index = report_template_parity_error ? TABLE_INDEX_WIDTH'(report_template_index)
          : TABLE_INDEX_WIDTH'(report_session_id);
    end else if (state_parity_hit) begin
      first_table = report_parity.table_id;
      first_index = report_parity.index;
    end else if (list_parity_hit) begin
      first_table = list_parity.table_id;
      first_index = list_parity.index;
    end else if (free_parity_hit) begin
      first_table = free_parity.table_id;
      first_index = free_parity.index;
    end else if (cancel_parity_hit) begin
      first_table = cancel_parity_table;
      first_index = cancel_parity_index;
    end else if (!host_parity_event) begin
      first_valid = 1'b0;
    end
  end

  logic [2:0] parity_add_q;
  logic first_valid_q;
  table_e first_table_q;
  logic [TABLE_INDEX_WIDTH-1:0] first_index_q;
  logic clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_add_q  <= '0;
      first_valid_q <= 1'b0;
      first_table_q <= TABLE_ORDER_TEMPLATE;
      first_index_q <= '0;
      clear_q       <= 1'b0;
    end else begin
      parity_add_q  <= 3'(order_parity_hit) + 3'(report_parity_hit) + 3'(state_parity_hit)
          + 3'(list_parity_hit) + 3'(free_parity_hit) + 3'(cancel_parity_hit)
          + 3'(host_parity_event);
      first_valid_q <= first_valid;
      first_table_q <= first_table;
      first_index_q <= first_index;
      clear_q <= counter_clear;
    end
  end

  // count and log

  // An event that meets a log clear is logged after it, so a clear never drops an event that
  // software could not have read.
  assign first_unlogged = first_valid_q && (!log_valid || log_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_count <= '0;
    end else if (clear_q) begin
      parity_count <= 32'(parity_add_q);
    end else begin
      parity_count <= parity_count + 32'(parity_add_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
      log_table <= TABLE_ORDER_TEMPLATE;
      log_index <= '0;
    end else if (first_unlogged) begin
      log_valid <= 1'b1;
      log_table <= first_table_q;
      log_index <= first_index_q;
    end else if (log_write) begin
      log_valid <= 1'b0;
      log_table <= TABLE_ORDER_TEMPLATE;
      log_index <= '0;
    end
  end

  // injection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_table <= '0;
      inject_arm   <= 1'b0;
    end else if (inject_write) begin
      inject_table <= inject_write_table;
      inject_arm   <= inject_write_arm;
    end else if (inject_taken) begin
      inject_arm <= 1'b0;
    end
  end

endmodule
