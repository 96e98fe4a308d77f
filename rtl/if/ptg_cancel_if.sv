interface ptg_cancel_if;
  import ptg_pkg::*;

  // generated cancel beats, one whole message at a time
  logic                           valid;
  logic                           ready;
  logic [         DATA_WIDTH-1:0] data;
  logic [         KEEP_WIDTH-1:0] keep;
  logic                           last;
  logic [      SESSION_WIDTH-1:0] session;
  logic                           due;

  // beats of every built cancel not yet taken, the presented one included
  logic [WAITING_BEATS_WIDTH-1:0] waiting_beats;

  modport generator(
      output valid,
      input ready,
      output data,
      output keep,
      output last,
      output session,
      output due,
      output waiting_beats
  );
  modport egress(
      input valid,
      output ready,
      input data,
      input keep,
      input last,
      input session,
      input due,
      input waiting_beats
  );
endinterface
