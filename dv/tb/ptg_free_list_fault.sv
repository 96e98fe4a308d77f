// bound into the free list, so that the test reaches its RAM without the path of the book above it
module ptg_free_list_fault;
  import ptg_state_test_pkg::*;

  always @(posedge tb_ptg_gate.clk)
    if (free_fault_slot >= 0) begin
      automatic int words = 0;
      for (int address = 0; address < free_fault_depth; address++) begin
        automatic logic [31:0] word = 32'(u_ram.g_flop.mem[address]);
        if ((word & ((32'h1 << free_fault_width) - 1)) == 32'(free_fault_slot)) begin
          u_ram.g_flop.mem[address][free_fault_width] = ~word[free_fault_width];
          words++;
        end
      end
      free_fault_words = words;
      free_fault_slot  = -1;
    end

endmodule

bind ptg_free_list ptg_free_list_fault u_free_list_fault ();
