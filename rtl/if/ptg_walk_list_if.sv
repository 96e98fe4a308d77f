interface ptg_walk_list_if;
  import ptg_pkg::*;

  // one read of a list head (session or account number) or of the next link of a slot in the
  // session or account list, issued in the cycle read and ready are both high and answered four
  // cycles later with every list change applied up to two cycles after the issue
  logic                                 read;
  logic                                 read_head;
  logic                                 read_account;
  logic         [ ACCOUNT_ID_WIDTH-1:0] read_index;
  logic                                 ready;
  logic                                 answer;
  link_t                                answer_link;
  logic                                 answer_error;

  // unlink applied in this cycle, with the links the lists unit read for it
  logic                                 remove;
  slot_t                                remove_slot;
  logic         [    SESSION_WIDTH-1:0] remove_session;
  logic         [ ACCOUNT_ID_WIDTH-1:0] remove_account;
  scope_links_t                         remove_links;

  // a list parity error has been found since reset
  logic                                 untrusted;

  // Session lists that hold an order, from the heads of this cycle. A head with bad parity is
  // shown as occupied, so that the walker still reads it and finds the error.
  logic         [     NUM_SESSIONS-1:0] session_occupied;

  // head of the session named in the cycle before, with the list change of that cycle applied
  logic         [    SESSION_WIDTH-1:0] head_session;
  link_t                                head_link;
  logic                                 head_error;

  // walker parity event (order-store entry or mark word), taken when parity_ready is high
  logic                                 parity_event;
  table_e                               parity_table;
  logic         [TABLE_INDEX_WIDTH-1:0] parity_index;
  logic                                 parity_ready;

  modport lists(
      input read,
      input read_head,
      input read_account,
      input read_index,
      output ready,
      output answer,
      output answer_link,
      output answer_error,
      output remove,
      output remove_slot,
      output remove_session,
      output remove_account,
      output remove_links,
      output untrusted,
      output session_occupied,
      input head_session,
      output head_link,
      output head_error,
      input parity_event,
      input parity_table,
      input parity_index,
      output parity_ready
  );
  modport walker(
      output read,
      output read_head,
      output read_account,
      output read_index,
      input ready,
      input answer,
      input answer_link,
      input answer_error,
      input remove,
      input remove_slot,
      input remove_session,
      input remove_account,
      input remove_links,
      input untrusted,
      input session_occupied,
      output head_session,
      input head_link,
      input head_error,
      output parity_event,
      output parity_table,
      output parity_index,
      input parity_ready
  );
endinterface
