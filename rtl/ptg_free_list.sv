module ptg_free_list
  import ptg_pkg::*;
#(
    parameter int NUM_ORDERS = DEFAULT_ORDERS
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  init_start,
    output logic  init_done,
    input  logic  push,
    input  slot_t push_slot,
    input  logic  pop,
    output logic  head_valid,
    output slot_t head_slot,
    output logic  ring_empty,
    output logic  parity_event
);

  localparam int SlotIndexWidth = $clog2(NUM_ORDERS);
  localparam int CountWidth = SlotIndexWidth + 1;
  localparam int PrefetchDepth = 4;
  localparam int PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int RamLatency = 3;
  localparam int WordWidth = SLOT_WIDTH + 1;
  localparam logic [SlotIndexWidth-1:0] SweepLast = SlotIndexWidth'(NUM_ORDERS - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(NUM_ORDERS);
  localparam logic [PrefetchCountWidth-1:0] PrefetchFull = PrefetchCountWidth'(PrefetchDepth);

  if (NUM_ORDERS < 2 * PrefetchDepth || NUM_ORDERS > 2 ** SLOT_WIDTH
      || NUM_ORDERS != 2 ** SlotIndexWidth) begin : g_bad_orders
    $error("NUM_ORDERS must be a power of two from 8 to 2^SLOT_WIDTH");
  end

  // init sweep writes slot i at address i
  logic                      sweep_active;
  logic                      sweep_done;
  logic [SlotIndexWidth-1:0] sweep_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active  <= 1'b0;
      sweep_done    <= 1'b0;
      sweep_address <= '0;
    end else if (init_start) begin
      sweep_active  <= 1'b1;
      sweep_done    <= 1'b0;
      sweep_address <= '0;
    end else if (sweep_active) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == SweepLast) begin
        sweep_active <= 1'b0;
        sweep_done   <= 1'b1;
      end
    end
  end

  // SRAM ring behind the prefetch stage
  logic [    SlotIndexWidth-1:0] read_pointer;
  logic [    SlotIndexWidth-1:0] write_pointer;
  logic [        CountWidth-1:0] stored;
  logic [PrefetchCountWidth-1:0] in_flight;
  logic [PrefetchCountWidth-1:0] staged;
  logic [        RamLatency-1:0] read_stage;
  logic                          arrival;
  logic                          direct;
  logic                          write_now;
  logic                          read_now;

  // A freed slot bypasses the SRAM only when nothing older is stored or on its way.
  assign arrival = read_stage[RamLatency-1];
  assign ring_empty = stored == '0 && in_flight == '0;
  assign direct = push && ring_empty && staged != PrefetchFull;
  assign write_now = push && !direct;
  assign read_now = !sweep_active && !write_now && stored != '0
      && staged + in_flight < PrefetchFull;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer  <= '0;
      write_pointer <= '0;
      stored        <= '0;
      in_flight     <= '0;
      read_stage    <= '0;
    end else if (init_start) begin
      read_pointer  <= '0;
      write_pointer <= '0;
      stored        <= '0;
      in_flight     <= '0;
      read_stage    <= '0;
    end else begin
      read_stage <= {read_stage[RamLatency-2:0], read_now};
      if (sweep_active && sweep_address == SweepLast) begin
        stored <= FullCount;
      end else begin
        stored <= stored + CountWidth'(write_now) - CountWidth'(read_now);
      end
      in_flight <= in_flight + PrefetchCountWidth'(read_now) - PrefetchCountWidth'(arrival);
      if (read_now) begin
        read_pointer <= read_pointer + 1'b1;
      end
      if (write_now) begin
        write_pointer <= write_pointer + 1'b1;
      end
    end
  end

  // SRAM
  logic                       ram_en;
  logic                       ram_we;
  logic  [SlotIndexWidth-1:0] ram_addr;
  logic  [     WordWidth-1:0] ram_wdata;
  logic  [     WordWidth-1:0] ram_rdata;
  slot_t                      sweep_slot;

  always_comb begin
    sweep_slot = '0;
    sweep_slot[SlotIndexWidth-1:0] = sweep_address;
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = read_pointer;
    ram_wdata = '0;
    if (sweep_active) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = sweep_address;
      ram_wdata = {^sweep_slot, sweep_slot};
    end else if (write_now) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = write_pointer;
      ram_wdata = {^push_slot, push_slot};
    end else if (read_now) begin
      ram_en = 1'b1;
    end
  end

  ptg_ram_sp #(
      .DEPTH  (NUM_ORDERS),
      .WIDTH  (WordWidth),
      .LATENCY(RamLatency)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // prefetch stage, head first
  slot_t prefetched  [PrefetchDepth];
  slot_t incoming;
  logic  arrival_bad;
  logic  append;

  // A slot read back with bad parity cannot be trusted, so it is dropped and reported.
  assign arrival_bad = arrival && ^ram_rdata;
  assign append = (arrival && !arrival_bad) || direct;
  assign incoming = arrival ? ram_rdata[SLOT_WIDTH-1:0] : push_slot;

  ptg_shift_queue #(
      .DEPTH  (PrefetchDepth),
      .entry_t(slot_t)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (init_start),
      .push      (append),
      .push_entry(incoming),
      .pop       (pop),
      .count     (staged),
      .entries   (prefetched)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      parity_event <= 1'b0;
    end else begin
      parity_event <= arrival_bad;
    end
  end

  assign head_valid = staged != '0;
  assign head_slot  = prefetched[0];

  // done once the prefetch stage has filled after the sweep
  always_ff @(posedge clk) begin
    if (!rst_n || init_start) begin
      init_done <= 1'b0;
    end else if (sweep_done && staged == PrefetchFull) begin
      init_done <= 1'b1;
    end
  end

endmodule
