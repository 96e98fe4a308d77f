package ptg_reset_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;

  localparam int ShortResetOrders = 150;
  localparam int ResetOrders = 60;

  class ptg_reset_tests extends ptg_state_tests;
    int resets;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      super.new(vif, model, sb, seed);
    endfunction

    static function bit owns(string name);
      return name == "short_reset";
    endfunction

    task traffic_burst(input int messages);
      start_background(64, 40);
      for (int i = 0; i < messages; i++) send(traffic.order(rng.below(64)));
    endtask

    // the background threads stop at the edge before rst_n falls, so nothing is queued after
    // the flush
    task short_reset(input int edges, input string where);
      longint checked;
      @(negedge vif.clk);
      background = 1'b0;
      @(posedge vif.clk);
      vif.rst_n <= 1'b0;
      orders.flush();
      reports.flush();
      refs.flush();
      checked = vif.reset_checked;
      $display("%0d-edge reset %s, rst_n low from cycle %0d", edges, where, vif.cycle + 1);
      leave_reset(edges - 1);
      if (vif.reset_checked - checked != edges)
        ptg_log::error($sformatf("reset %s held for %0d edges, %0d intended", where,
                                 vif.reset_checked - checked, edges));
      resets++;
    endtask

    // both banks hold the same configuration, so one more switch changes nothing else
    task set_active_bank(input bit bank);
      bit [31:0] status;
      reg_read(RegStatus, status);
      if (status[StatusActiveBank] != bank) commit_and_settle();
    endtask

    task test_short_reset();
      int power_up = 9;
      longint accept;
      void'($value$plusargs("RESET_EDGES=%d", power_up));
      if (vif.reset_checked != power_up)
        ptg_log::error($sformatf("power-up reset held for %0d edges, %0d intended",
                                 vif.reset_checked, power_up));

      configure(1'b0, 1'b0);
      egress.ready_percent = 70;
      notices.ready_percent = 60;
      audits.ready_percent = 60;
      traffic_burst(ShortResetOrders);
      stop_background();
      drain();
      check_counters();

      // the reset in traffic switches the active bank back from 1 to 0, the one after a COMMIT
      // undoes the switch that the COMMIT made
      for (int edges = 1; edges <= 2; edges++) begin
        configure(1'b0, 1'b0);
        set_active_bank(1'b1);
        traffic_burst(ResetOrders);
        short_reset(edges, "in traffic");

        configure(1'b0, 1'b0);
        set_active_bank(1'b0);
        traffic_burst(ResetOrders);
        write_account(account_pool[rng.below(account_pool.size())], 1'b1,
                      64'(rng.range(1000, 100000)) * 64'(rng.range(1000, 100000)));
        commit(accept);
        repeat (rng.below(BankSwitchDelay + 2)) @(posedge vif.clk);
        short_reset(edges, $sformatf("%0d cycles after a COMMIT accepted in cycle %0d",
                                     vif.cycle - accept, accept));
      end

      configure(1'b0, 1'b0);
      traffic_burst(ShortResetOrders);
      stop_background();
      drain();
      check_counters();
      if (resets != 4) ptg_log::error($sformatf("%0d short resets run, 4 intended", resets));
    endtask

    virtual task run_state(input string name, output bit found);
      if (name == "short_reset") begin
        found = 1'b1;
        test_short_reset();
      end else begin
        super.run_state(name, found);
      end
    endtask
  endclass

endpackage
