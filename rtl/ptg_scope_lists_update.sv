module ptg_scope_lists_update
  import ptg_pkg::*;
#(
    parameter int NUM_ACCOUNTS = DEFAULT_ACCOUNTS,
    parameter int NUM_ORDERS = DEFAULT_ORDERS,
    localparam int SLOT_ADDRESS_WIDTH = $clog2(NUM_ORDERS),
    localparam int ACCOUNT_ADDRESS_WIDTH = $clog2(NUM_ACCOUNTS)
) (
    // operation in the update stage
    input logic                              insert,
    input logic                              remove,
    input slot_t                             slot,
    input logic  [ACCOUNT_ADDRESS_WIDTH-1:0] account,

    // heads and links read for it
    input link_t session_head,
    input link_t account_head,
    input link_t session_next,
    input link_t session_previous,
    input link_t account_next,
    input link_t account_previous,

    // table writes, port 0 first
    output logic  [1:0]                            session_next_write,
    output logic  [1:0][   SLOT_ADDRESS_WIDTH-1:0] session_next_address,
    output link_t [1:0]                            session_next_link,
    output logic  [1:0]                            session_previous_write,
    output logic  [1:0][   SLOT_ADDRESS_WIDTH-1:0] session_previous_address,
    output link_t [1:0]                            session_previous_link,
    output logic  [1:0]                            account_next_write,
    output logic  [1:0][   SLOT_ADDRESS_WIDTH-1:0] account_next_address,
    output link_t [1:0]                            account_next_link,
    output logic  [1:0]                            account_previous_write,
    output logic  [1:0][   SLOT_ADDRESS_WIDTH-1:0] account_previous_address,
    output link_t [1:0]                            account_previous_link,
    output logic  [1:0]                            account_head_write,
    output logic  [1:0][ACCOUNT_ADDRESS_WIDTH-1:0] account_head_address,
    output link_t [1:0]                            account_head_link,
    output logic                                   session_head_write,
    output link_t                                  session_head_link
);

  logic  [SLOT_ADDRESS_WIDTH-1:0] slot_address;
  link_t                          inserted;

  assign slot_address = slot[SLOT_ADDRESS_WIDTH-1:0];
  assign inserted = '{valid: 1'b1, slot: slot};

  always_comb begin
    session_next_write       = '0;
    session_next_address     = '0;
    session_next_link        = '0;
    session_previous_write   = '0;
    session_previous_address = '0;
    session_previous_link    = '0;
    account_next_write       = '0;
    account_next_address     = '0;
    account_next_link        = '0;
    account_previous_write   = '0;
    account_previous_address = '0;
    account_previous_link    = '0;
    account_head_write       = '0;
    account_head_address     = '0;
    account_head_link        = '0;
    session_head_write       = 1'b0;
    session_head_link        = '0;

    if (insert) begin
      // new slot at the head, old heads point back to it
      session_next_write[0]       = 1'b1;
      session_next_address[0]     = slot_address;
      session_next_link[0]        = session_head;
      session_previous_write[0]   = 1'b1;
      session_previous_address[0] = slot_address;
      session_previous_write[1]   = session_head.valid;
      session_previous_address[1] = session_head.slot[SLOT_ADDRESS_WIDTH-1:0];
      session_previous_link[1]    = inserted;
      account_next_write[0]       = 1'b1;
      account_next_address[0]     = slot_address;
      account_next_link[0]        = account_head;
      account_previous_write[0]   = 1'b1;
      account_previous_address[0] = slot_address;
      account_previous_write[1]   = account_head.valid;
      account_previous_address[1] = account_head.slot[SLOT_ADDRESS_WIDTH-1:0];
      account_previous_link[1]    = inserted;
      account_head_write[0]       = 1'b1;
      account_head_address[0]     = account;
      account_head_link[0]        = inserted;
      session_head_write          = 1'b1;
      session_head_link           = inserted;
    end else if (remove) begin
      // session list unlink
      if (session_previous.valid) begin
        session_next_write[0]   = 1'b1;
        session_next_address[0] = session_previous.slot[SLOT_ADDRESS_WIDTH-1:0];
        session_next_link[0]    = session_next;
      end else begin
        session_head_write = 1'b1;
        session_head_link  = session_next;
      end
      session_previous_write[0]   = session_next.valid;
      session_previous_address[0] = session_next.slot[SLOT_ADDRESS_WIDTH-1:0];
      session_previous_link[0]    = session_previous;

      // account list unlink
      if (account_previous.valid) begin
        account_next_write[0]   = 1'b1;
        account_next_address[0] = account_previous.slot[SLOT_ADDRESS_WIDTH-1:0];
        account_next_link[0]    = account_next;
      end else begin
        account_head_write[0]   = 1'b1;
        account_head_address[0] = account;
        account_head_link[0]    = account_next;
      end
      account_previous_write[0]   = account_next.valid;
      account_previous_address[0] = account_next.slot[SLOT_ADDRESS_WIDTH-1:0];
      account_previous_link[0]    = account_previous;
    end
  end

endmodule
