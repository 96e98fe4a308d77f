module ptg_fifo_shape_tb #(
    parameter int WIDTH = 12,
    parameter int DEPTH = 8
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int COUNT_WIDTH = $clog2(DEPTH) + 1;
  localparam int ERROR_PRINT_LIMIT = 10;
  localparam int PHASE_CYCLES = 200;

  logic                   rst_n;
  logic                   push;
  logic [      WIDTH-1:0] push_data;
  logic                   full;
  logic                   pop;
  logic [      WIDTH-1:0] pop_data;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;

  // reference queue and scoreboard
  logic [      WIDTH-1:0] model            [$];
  int                     pushes;
  int                     pops;
  int                     both;
  int                     full_cycles;
  int                     empty_after_data;
  int                     resets;

  ptg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR: fifo %0dx%0d at %0t: %s", DEPTH, WIDTH, $time, message);
    end
  endtask

  // outputs against the reference, in the middle of the cycle
  task automatic check_outputs();
    if (count !== COUNT_WIDTH'(model.size())) begin
      fail($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (empty !== (model.size() == 0)) begin
      fail($sformatf("empty %b with %0d entries", empty, model.size()));
    end
    if (full !== (model.size() == DEPTH)) begin
      fail($sformatf("full %b with %0d entries", full, model.size()));
    end
    if (model.size() > 0 && pop_data !== model[0]) begin
      fail($sformatf("head %h, expected %h", pop_data, model[0]));
    end
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    bit seen_data;

    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    both = 0;
    full_cycles = 0;
    empty_after_data = 0;
    resets = 0;
    seen_data = 1'b0;
    push_percent = 50;
    pop_percent = 50;

    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      check_outputs();
      if (full) full_cycles++;
      if (empty && seen_data) empty_after_data++;
      if (!empty) seen_data = 1'b1;

      // traffic mix changes every phase so that the queue fills and drains
      if (cycle % PHASE_CYCLES == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      // occasional reset with entries inside
      if ($urandom_range(999) == 0 && model.size() > 0) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        @(negedge clk);
        model.delete();
        resets++;
        rst_n = 1'b1;
        continue;
      end

      push = !full && $urandom_range(99) < push_percent;
      pop = !empty && $urandom_range(99) < pop_percent;
      push_data = WIDTH'({$urandom, $urandom, $urandom});

      @(negedge clk);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
      if (push && pop) both++;
    end

    push = 1'b0;
    pop  = 1'b0;
    @(negedge clk);
    check_outputs();

    $display("fifo %0dx%0d: %0d pushes, %0d pops, %0d both, %0d full, %0d empty, %0d resets",
             DEPTH, WIDTH, pushes, pops, both, full_cycles, empty_after_data, resets);
    // a single entry is never pushed and popped in one cycle, because push waits for !full
    if (pushes < cycles / 4 || (DEPTH > 1 && both == 0) || full_cycles == 0
        || empty_after_data == 0 || resets == 0) begin
      fail("traffic did not reach full, empty, reset and simultaneous push and pop");
    end
    done = 1'b1;
  end

endmodule
