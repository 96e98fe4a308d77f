package ptg_port_test_pkg;
  import ptg_pkg::*;
  import ptg_model_pkg::*;
  import ptg_book_model_pkg::*;
  import ptg_tb_pkg::*;
  import ptg_test_pkg::*;
  import ptg_state_test_pkg::*;

  localparam int CommitWaitLimit = 8;
  // The counting delay after a commit is left open, so a count must show within this
  // generous number of cycles after the latest commit cycle.
  localparam int CountBound = 100;
  localparam int ReadyWatchAfter = 64;
  localparam int FillTemplateIndex = 15;
  localparam bit [31:0] FillTypeNoQuantity = 32'h0045_5837;

  class ptg_port_tests extends ptg_state_tests;
    bit [11:0] poll_address;
    longint poll_next;
    bit poll_running;
    ptg_host_request polled[$];
    longint last_sched;

    function new(virtual ptg_tb_if vif, ptg_model model, ptg_scoreboard sb, bit [63:0] seed);
      super.new(vif, model, sb, seed);
      last_sched = LongintMin / 2;
    endfunction

    static function bit owns(string name);
      return name == "report_count_timing" || name == "ref_ready_init";
    endfunction

    static function string counter_name(bit [11:0] address);
      if (address == RegReportsInvalid) return "REPORTS_INVALID";
      if (address == RegReportsUnknown) return "REPORTS_UNKNOWN";
      return $sformatf("REPORTS_BY_KIND[%0d]", (address - RegReportsByKind) / 4);
    endfunction

    function bit [31:0] model_count(bit [11:0] address);
      if (address == RegReportsInvalid) return model.reports_invalid;
      if (address == RegReportsUnknown) return model.reports_unknown;
      return model.reports_by_kind[(address-RegReportsByKind)/4];
    endfunction

    // a read presented in its start cycle, accepted there when no response is waiting
    function ptg_host_request planned_read(bit [11:0] address, longint start);
      ptg_host_request request = new();
      request.address = address;
      request.start_cycle = start;
      host.reads.push_back(request);
      return request;
    endfunction

    // one read of the polled register every other cycle
    task poll_counter();
      while (poll_running) begin
        while (host.reads.size() < 2) begin
          polled.push_back(planned_read(poll_address, poll_next));
          poll_next += 2;
        end
        @(posedge vif.clk);
      end
    endtask

    function ptg_verdict committed_verdict(longint c0);
      for (int i = sb.committed_reports.size() - 1; i >= 0; i--)
        if (sb.committed_reports[i].c0 == c0) return sb.committed_reports[i];
      return null;
    endfunction

    // a report sent alone while one counter is read, which must count it once, after its commit
    task count_round(input ptg_stimulus report, input bit [11:0] address);
      string name = counter_name(address);
      bit [31:0] old_count;
      longint r_end;
      longint r_sched;
      longint earliest;
      longint latest;
      longint first_new = LongintMax;
      bit commit_read = 1'b0;
      int early_reads = 0;
      ptg_verdict v;

      settle();
      old_count = model_count(address);
      polled.delete();
      poll_address = address;
      poll_next = vif.cycle + 4;
      poll_running = 1'b1;
      fork
        poll_counter();
      join_none
      report.start_cycle = vif.cycle + 20;
      reports.queue.push_back(report);

      do @(negedge vif.clk); while (!(report.c0 >= 0 && vif.report_end));
      r_end = vif.cycle;
      r_sched = r_end > last_sched + ReportSpacing ? r_end : last_sched + ReportSpacing;
      last_sched = r_sched;

      // Without order traffic or host state writes the report commits in its ready cycle, so
      // the earliest and the actual commit cycle are the same.
      earliest = r_sched + ReportReady;
      latest = earliest + CommitWaitLimit;
      if ((earliest - poll_next) % 2 != 0) poll_next++;
      while (vif.cycle < latest + CountBound) @(negedge vif.clk);
      poll_running = 1'b0;
      foreach (polled[i]) while (!polled[i].done) @(posedge vif.clk);

      // A read accepted in cycle a returns the state of cycle a, and a commit takes effect at
      // the end of its cycle, so reads up to and including the commit cycle show the old count.
      foreach (polled[i]) begin
        ptg_host_request r = polled[i];
        if (r.response != RespOkay) begin
          ptg_log::error($sformatf("%s read in cycle %0d answered %0d", name, r.accept, r.response));
          continue;
        end
        if (r.accept == earliest) commit_read = 1'b1;
        if (r.data == old_count + 1) begin
          if (r.accept < first_new) first_new = r.accept;
          if (r.accept <= earliest) early_reads++;
        end else if (r.data == old_count) begin
          if (r.accept > first_new)
            ptg_log::error($sformatf("%s falls back to %0d in cycle %0d after counting '%s' in cycle %0d",
                                     name, r.data, r.accept, report.label, first_new));
        end else begin
          ptg_log::error($sformatf("%s reads %0d in cycle %0d, expected %0d or %0d around '%s'",
                                   name, r.data, r.accept, old_count, old_count + 1, report.label));
        end
      end
      if (early_reads > 0)
        ptg_log::error($sformatf("%s shows '%s' counted in %0d reads accepted up to its commit cycle %0d, the first in cycle %0d (tlast %0d, r_sched %0d)",
                                 name, report.label, early_reads, earliest, first_new, r_end, r_sched));
      if (!commit_read)
        ptg_log::error($sformatf("no %s read accepted in the commit cycle %0d", name, earliest));
      if (first_new == LongintMax)
        ptg_log::error($sformatf("%s does not count '%s' by cycle %0d (latest commit %0d plus %0d)",
                                 name, report.label, latest + CountBound, latest, CountBound));
      else
        $display("%s: tlast %0d, commit %0d, first read of the count %0d", report.label, r_end,
                 earliest, first_new);

      // the premises, by the model
      settle();
      v = committed_verdict(report.c0);
      if (v == null)
        ptg_log::error($sformatf("'%s' with first beat in %0d was not committed", report.label, report.c0));
      else if (v.commit != earliest)
        ptg_log::error($sformatf("'%s' commits in cycle %0d by the model, planned %0d", report.label,
                                 v.commit, earliest));
      if (model_count(address) != old_count + 1)
        ptg_log::error($sformatf("the model counts '%s' as %s %0d, the test expects %0d", report.label,
                                 name, model_count(address), old_count + 1));
      check_counters();
    endtask

    // a fill template of the session's layout without QUANTITY, under a type of its own
    task write_fill_without_quantity(input int session);
      template_t t = report_template(session, REPORT_FILL);
      t.type_value = FillTypeNoQuantity;
      t.fields[FIELD_QUANTITY].present = 1'b0;
      write_template(TableReportTemplate, FillTemplateIndex, t);
      settle_both_banks(1);
    endtask

    function ptg_stimulus fill_without_quantity(int session, bit [63:0] clordid);
      template_t t = report_template(session, REPORT_FILL);
      ptg_stimulus s = report_for(session, REPORT_FILL, clordid, 64'd5);
      ptg_builder::put(s.bytes, int'(t.type_offset), int'(t.type_width_m1) + 1, t.type_big_endian,
                       64'(FillTypeNoQuantity));
      s.expect_reason = REASON_FIELD;
      s.label = "fill without QUANTITY";
      return s;
    endfunction

    function ptg_stimulus expected_report(int session, int kind, bit [63:0] clordid,
                                          bit [63:0] quantity, reason_e reason, string label);
      ptg_stimulus s = report_for(session, kind, clordid, quantity);
      s.expect_reason = reason;
      s.label = label;
      return s;
    endfunction

    task test_report_count_timing();
      int session = 5;
      bit [63:0] clordid = 64'h4d;
      bit [63:0] other = 64'h4e;
      int account;
      int instrument;
      bit [63:0] price;
      configure(1'b1, 1'b0);
      write_fill_without_quantity(session);
      sb.keep_commits = 1'b1;
      account = account_pool[2];
      instrument = instrument_pool[2];
      price = order_ticks(session, instrument);

      // reports of a released order
      send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd100, price, clordid),
                     REASON_NONE));
      count_round(expected_report(session, REPORT_NEW_ACK, clordid, 64'd100, REASON_NONE, "new ack"),
                  RegReportsByKind + 12'(4 * REPORT_NEW_ACK));
      count_round(expected_report(session, REPORT_FILL, clordid, 64'd10, REASON_NONE, "fill of 10"),
                  RegReportsByKind + 12'(4 * REPORT_FILL));
      count_round(expected_report(session, REPORT_FILL, clordid, 64'd0, REASON_FIELD, "fill of 0"),
                  RegReportsInvalid);
      count_round(fill_without_quantity(session, clordid), RegReportsInvalid);
      count_round(expected_report(session, REPORT_CANCEL_REJ, clordid, 64'd1, REASON_NONE,
                                  "cancel reject of a live order"),
                  RegReportsByKind + 12'(4 * REPORT_CANCEL_REJ));
      send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd200, price,
                                clordid), REASON_NONE));
      count_round(expected_report(session, REPORT_REPLACE_ACK, clordid, 64'd200, REASON_NONE, "replace ack"),
                  RegReportsByKind + 12'(4 * REPORT_REPLACE_ACK));
      send(expecting(make_order(session, ORDER_REPLACE, account, instrument, SideBuy, 64'd300, price,
                                clordid), REASON_NONE));
      count_round(expected_report(session, REPORT_REPLACE_REJ, clordid, 64'd300, REASON_NONE,
                                  "replace reject"),
                  RegReportsByKind + 12'(4 * REPORT_REPLACE_REJ));
      count_round(expected_report(session, REPORT_CANCEL, clordid, 64'd1, REASON_NONE, "cancel confirm"),
                  RegReportsByKind + 12'(4 * REPORT_CANCEL));

      // an order reject, then cancel rejects of a key the book does not hold
      send(expecting(make_order(session, ORDER_NEW, account, instrument, SideBuy, 64'd100, price, other),
                     REASON_NONE));
      count_round(expected_report(session, REPORT_REJECT, other, 64'd1, REASON_NONE, "order reject"),
                  RegReportsByKind + 12'(4 * REPORT_REJECT));
      count_round(expected_report(session, REPORT_CANCEL_REJ, 64'h4f, 64'd1, REASON_NONE,
                                  "cancel reject of an unknown key"), RegReportsUnknown);
      count_round(expected_report(session, REPORT_CANCEL_REJ, 64'h50, 64'd1, REASON_NONE,
                                  "second cancel reject of an unknown key"),
                  RegReportsByKind + 12'(4 * REPORT_CANCEL_REJ));
    endtask

    function bit watching(longint rise);
      return rise < 0 || vif.cycle < rise + ReadyWatchAfter;
    endfunction

    // one reset with STATUS read in every other cycle from the given phase, and the three
    // stream readies sampled in every cycle
    task ready_round(input int phase, inout bit rise_read);
      bit [2:0] ready[longint];
      ptg_host_request status_reads[$];
      longint release_cycle = -1;
      longint rise[3] = '{-1, -1, -1};
      longint next_start;
      string names[3] = '{"s_order_tready", "s_report_tready", "s_ref_ready"};

      drain();
      repeat (8) @(posedge vif.clk);
      reset_dut(8);

      do @(negedge vif.clk); while (!vif.rst_n);
      release_cycle = vif.cycle;
      next_start = release_cycle + 2 + phase;
      while (watching(rise[0]) || !status_reads[$].done) begin
        bit [2:0] now = {vif.ref_ready, vif.report_ready, vif.order_ready};
        ready[vif.cycle] = now;
        for (int p = 0; p < 3; p++) begin
          if (now[p] && rise[p] < 0) rise[p] = vif.cycle;
          if (!now[p] && rise[p] >= 0)
            ptg_log::error($sformatf("%s low in cycle %0d after rising in %0d, with no traffic", names[p],
                                     vif.cycle, rise[p]));
        end
        if (vif.cycle - release_cycle > sb.init_limit + 400) begin
          ptg_log::error($sformatf("stream readies %b %0d cycles after reset", now, vif.cycle - release_cycle));
          break;
        end
        while (watching(rise[0]) && host.reads.size() < 2) begin
          status_reads.push_back(planned_read(RegStatus, next_start));
          next_start += 2;
        end
        @(negedge vif.clk);
      end
      foreach (status_reads[i]) while (!status_reads[i].done) @(posedge vif.clk);

      $display("phase %0d: reset released in cycle %0d, s_order_tready rises in %0d, s_report_tready in %0d, s_ref_ready in %0d",
               phase, release_cycle, rise[0], rise[1], rise[2]);
      if (rise[2] != rise[0] || rise[1] != rise[0])
        ptg_log::error($sformatf("s_ref_ready rises in cycle %0d, s_order_tready in %0d and s_report_tready in %0d",
                                 rise[2], rise[0], rise[1]));

      // A read accepted in cycle a returns STATUS as it stood in cycle a, so its INIT_DONE is
      // compared with the readies sampled in a.
      foreach (status_reads[i]) begin
        ptg_host_request r = status_reads[i];
        if (r.response != RespOkay || r.accept != r.start_cycle) begin
          ptg_log::error($sformatf("STATUS read planned for cycle %0d accepted in %0d, answered %0d",
                                   r.start_cycle, r.accept, r.response));
          continue;
        end
        if (!ready.exists(r.accept)) begin
          ptg_log::error($sformatf("STATUS read accepted in cycle %0d, outside the sampled cycles", r.accept));
          continue;
        end
        if (r.accept == rise[0]) rise_read = 1'b1;
        for (int p = 0; p < 3; p++)
          if (r.data[StatusInitDone] != ready[r.accept][p])
            ptg_log::error($sformatf("STATUS.INIT_DONE reads %0d in cycle %0d while %s is %0d",
                                     r.data[StatusInitDone], r.accept, names[p], ready[r.accept][p]));
      end
    endtask

    // the same reset with both read phases, so that one STATUS read falls in the rise cycle
    task test_ref_ready_init();
      bit rise_read = 1'b0;
      for (int phase = 0; phase < 2; phase++) ready_round(phase, rise_read);
      if (!rise_read) ptg_log::error("no STATUS read fell in the cycle in which the stream ports rose");
      check_identity();
    endtask

    virtual task run_state(input string name, output bit found);
      found = 1'b1;
      case (name)
        "report_count_timing": test_report_count_timing();
        "ref_ready_init": test_ref_ready_init();
        default: found = 1'b0;
      endcase
    endtask
  endclass

endpackage
