interface ptg_cancel_record_if;
  import ptg_pkg::*;

  // audit fields of one generated cancel, taken when both valid and ready are high
  logic                                   valid;
  logic                                   ready;
  logic        [       SESSION_WIDTH-1:0] session;
  logic        [TEMPLATE_INDEX_WIDTH-1:0] template_index;
  logic        [                     2:0] kind;
  logic        [    BYTE_COUNT_WIDTH-1:0] byte_count;
  logic        [       CLORDID_WIDTH-1:0] clordid;
  logic        [    ACCOUNT_ID_WIDTH-1:0] account;
  logic        [ INSTRUMENT_ID_WIDTH-1:0] instrument;
  logic        [      QUANTITY_WIDTH-1:0] quantity;
  logic signed [         PRICE_WIDTH-1:0] price;
  logic        [          TIME_WIDTH-1:0] timestamp;

  // Records the audit FIFO can take for generated cancels in this cycle beyond its room for the
  // messages in the pipeline (see ptg_audit), and the records of cancels taken for building that
  // are not yet written.
  logic        [    AUDIT_ROOM_WIDTH-1:0] room;
  logic        [CANCEL_PENDING_WIDTH-1:0] pending;

  modport generator(
      output valid,
      input ready,
      output session,
      output template_index,
      output kind,
      output byte_count,
      output clordid,
      output account,
      output instrument,
      output quantity,
      output price,
      output timestamp,
      input room,
      output pending
  );
  modport audit(
      input valid,
      output ready,
      input session,
      input template_index,
      input kind,
      input byte_count,
      input clordid,
      input account,
      input instrument,
      input quantity,
      input price,
      input timestamp,
      output room,
      input pending
  );
endinterface
