interface ptg_credit_if;
  // each consumer says whether it can take a whole new message
  logic egress_ok;
  logic notice_ok;
  logic audit_ok;

  modport egress(output egress_ok);
  modport notice(output notice_ok);
  modport audit(output audit_ok);
  modport framer(input egress_ok, input notice_ok, input audit_ok);
endinterface
