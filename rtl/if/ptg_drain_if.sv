interface ptg_drain_if;
  // one strobe per order-side message, in message order, once its last beat has left the egress
  // or was dropped with the message
  logic message_done;

  modport egress(output message_done);
  modport sink(input message_done);
endinterface
