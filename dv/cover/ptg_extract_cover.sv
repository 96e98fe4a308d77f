module ptg_extract_cover
  import ptg_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            key_valid,
    input logic                            matched,
    input logic [TEMPLATE_INDEX_WIDTH-1:0] template_index,
    input logic [        LAYOUT_WIDTH-1:0] layout,
    input logic                            truncated,
    input logic                            price_valid,
    input logic                            price_saturated,
    input logic                            account_in_range,
    input logic                            instrument_in_range,
    input logic                            irq
);

  // cycles since reset
  int reset_age;

  ptg_reset_age #(.LIMIT(1)) u_reset_age (.clk, .rst_n, .age(reset_age));

  covergroup extract_cg @(posedge clk);
    layout: coverpoint layout iff (rst_n && key_valid && matched) {
      bins layout[] = {[0:3]};
    }
  endgroup

  extract_cg extract_group = new;

  later_template :
  cover property (@(posedge clk) disable iff (!rst_n)
      key_valid && matched && template_index != '0);

  field_past_message :
  cover property (@(posedge clk) disable iff (!rst_n) key_valid && matched && truncated);

  account_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) key_valid && matched && !account_in_range);

  instrument_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      key_valid && matched && !instrument_in_range);

  price_saturated_seen :
  cover property (@(posedge clk) disable iff (!rst_n) price_valid && price_saturated);

  interrupt_raised :
  cover property (@(posedge clk) disable iff (!rst_n) reset_age >= 1 && $rose(irq));

endmodule

bind ptg_gate ptg_extract_cover u_extract_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .key_valid          (order_record.key_valid),
    .matched            (order_record.matched),
    .template_index     (order_record.template_index),
    .layout             (order_record.layout),
    .truncated          (order_record.truncated),
    .price_valid        (order_record.price_valid),
    .price_saturated    (order_record.price_saturated),
    .account_in_range   (order_record.account_in_range),
    .instrument_in_range(order_record.instrument_in_range),
    .irq                (irq)
);
