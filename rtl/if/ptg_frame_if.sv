interface ptg_frame_if;
  import ptg_pkg::*;

  // message start, in c0 + 1
  logic                        start;
  logic [   SESSION_WIDTH-1:0] start_session;
  logic [      TIME_WIDTH-1:0] start_time;
  logic                        start_bank;

  // framing result, c24 for orders and r_sched + 1 for reports
  logic                        done;
  logic [BYTE_COUNT_WIDTH-1:0] byte_count;
  logic                        fault;

  modport source(
      output start,
      output start_session,
      output start_time,
      output start_bank,
      output done,
      output byte_count,
      output fault
  );
  modport sink(
      input start,
      input start_session,
      input start_time,
      input start_bank,
      input done,
      input byte_count,
      input fault
  );
endinterface
