interface ptg_cancel_if;
  import ptg_pkg::*;

  // generated cancel beats, one whole message at a time
  logic                     valid;
  logic                     ready;
  logic [   DATA_WIDTH-1:0] data;
  logic [   KEEP_WIDTH-1:0] keep;
  logic                     last;
  logic [SESSION_WIDTH-1:0] session;
  logic                     due;

  modport generator(
      output valid,
      input ready,
      output data,
      output keep,
      output last,
      output session,
      output due
  );
  modport egress(
      input valid,
      output ready,
      input data,
      input keep,
      input last,
      input session,
      input due
  );
endinterface
