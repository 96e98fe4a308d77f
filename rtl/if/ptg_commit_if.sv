interface ptg_commit_if;
  import ptg_pkg::*;

  typedef enum logic [1:0] {
    SOURCE_ORDER  = 2'd0,
    SOURCE_REPORT = 2'd1,
    SOURCE_HOST   = 2'd2
  } source_e;

  // commit window: C0 strobe, C1 result, then the verdict that selects candidates
  logic           c0;
  source_e        source;
  logic           c1_valid;
  reason_vector_t c1_fail;
  logic           apply;
  logic           apply_release;

  modport sequencer(
      output c0,
      output source,
      input c1_valid,
      input c1_fail,
      output apply,
      output apply_release
  );
  modport unit(
      input c0,
      input source,
      output c1_valid,
      output c1_fail,
      input apply,
      input apply_release
  );
endinterface
