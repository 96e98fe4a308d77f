interface ptg_beat_if;
  import ptg_pkg::*;

  logic                        valid;
  logic                        sop;
  logic                        last;
  logic [      DATA_WIDTH-1:0] data;
  logic [      KEEP_WIDTH-1:0] keep;
  logic [BEAT_INDEX_WIDTH-1:0] index;
  logic [   SESSION_WIDTH-1:0] session;

  modport source(
      output valid,
      output sop,
      output last,
      output data,
      output keep,
      output index,
      output session
  );
  modport sink(
      input valid,
      input sop,
      input last,
      input data,
      input keep,
      input index,
      input session
  );
endinterface
