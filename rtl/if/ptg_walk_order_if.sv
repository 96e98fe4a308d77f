interface ptg_walk_order_if;
  import ptg_pkg::*;

  // one order-store read, issued when read and ready are both high and answered in order with
  // the entry as left by every commit applied before the answer cycle
  logic         read;
  slot_t        slot;
  logic         ready;
  logic         answer;
  order_entry_t entry;

  modport book(input read, input slot, output ready, output answer, output entry);
  modport walker(output read, output slot, input ready, input answer, input entry);
endinterface
