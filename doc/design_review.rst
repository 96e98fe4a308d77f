Design Review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked from the
requirements and the plan alone. Each fault below was shown with a concrete failing case and fixed
in the plan, and the fix is part of the interface specification. A second review of the plan added
the cases marked R. The last column names the test or run that covers each case. Where that test
does not exist yet, the column says so, and the case is listed with the unbuilt feature in the
known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - The egress stalls and ingress credit is checked every cycle, so TREADY falls after beat 2 of
       a 48-byte order. The capture window closes at c8 without the account and quantity, and the
       verdict belongs to another message. An upstream TVALID gap has the same effect.
     - high
     - Credit is decided once before the first beat and TREADY then stays high to TLAST. An
       order-side gap, TUSER change or missing TLAST by the 24th beat is a framing reject known by
       c24. Reports may have gaps and are timed from TLAST.
     - ``gate_egress_stall`` (a stall at every beat position of 48-byte and 192-byte messages),
       ``gate_framing`` (order gaps and the other framing faults), ``gate_reports`` (reports with
       gaps) and ``gate_random_1`` to ``gate_random_3`` (random egress ready), plus the framer
       unit test.
   * - DR2
     - 56-byte orders back to back commit every 7 cycles. With a 3-cycle commit spacing and 6
       cycles between reports, one report commits per 7 cycles and the report backlog grows without
       bound. A host state write never finds a slot at full load.
     - high
     - A two-cycle commit window in which an operation's C0 takes the previous operation's
       registered candidates selected by its verdict. Reports and host state writes are served in
       order, each at the first cycle 2 away from every other commit.
     - Not built yet. Planned: random run with orders at 6, 7 and 8 cycle spacing and reports at
       full rate asserting a bounded report queue, and a host position write under full load.
   * - DR3
     - Session 9 is killed with mass cancel while 63 sessions keep the egress full. No message
       boundary ever finds no released beat waiting, so no cancel goes out.
     - high
     - A due cancel takes the next message boundary ahead of released messages, and ingress credit
       counts the beats of waiting cancels.
     - Not built yet. Planned: mass cancel under full ingress load measuring the interval.
   * - DR4
     - 30,000 live orders, of which account 9 holds 3. An occupancy scan visits 13,800 buckets to
       find them, far from one cancel per 8 cycles.
     - high
     - Per-session and per-account doubly linked lists of live order slots. A scoped pass follows
       its list, and a global pass follows every session list.
     - Not built yet. Planned: scoped and global mass cancel on a large book, and a delete of the
       order under the cursor during a pass.
   * - DR5
     - 16,384 four-way buckets overflow from about 6,600 random live keys, and about 20% of orders
       are rejected with BOOK_FULL at 65,536.
     - high
     - Orders live in 65,536 slots from a free list, indexed by a two-choice table of 2 x 8,192
       buckets of eight ways.
     - Not built yet. Planned: fill the book with 65,536 random keys and report the BOOK_FULL count
       with the model agreeing on every verdict.
   * - DR6
     - A replace ack commits and a partial fill of the same order 6 cycles later releases at the old
       price from its prefetch. A replace committing 3 cycles after a fill computes its increase
       from the pre-fill open quantity.
     - high
     - A fill computes both notionals before C0 and selects one in C1. A replace's increase is
       formed in the window from forwarded values.
     - Not built yet. Planned: replace ack then fill 2 to 8 cycles later, fill then replace 2 to 8
       cycles later, and a fill for an order whose replace is in flight.
   * - DR7
     - A kill with mass cancel is written in cycle 1000. An order of that scope with c0 = 1003 is
       released and inserted at 1028, after the walker passed it, or its cancel leaves before it.
     - high
     - A pass starts no earlier than w + 36 and only once every message with c0 <= w + 3 has left
       the egress.
     - Not built yet. Planned: in-scope orders at c0 = w - 26 to w + 3 each get exactly one cancel
       that leaves after the order.
   * - DR8
     - Two replaces of one order 6 cycles apart. The second overwrites the pending values and
       releases a decrease at send, and the gate under-reserves from then on.
     - high
     - At most one replace pending per order. A second is rejected with REPLACE_PENDING.
     - Not built yet. Planned: a second replace before and after the first one's ack.
   * - DR9
     - A pair is bought and fully filled, then sold and fully filled. The live count never drops on
       a fill to zero, so the flat pair is never freed and its bucket fills with dead entries.
     - medium
     - Every delete of a book entry decrements the pair's live count, and a flat entry is freed in
       that commit.
     - Not built yet. Planned: repeated full fills on pairs of one bucket, then a new pair in it is
       accepted, with live counts read back.
   * - R1
     - Sessions 0 to 31 use layout A and 32 to 63 layout B, but the active bank holds one cancel
       image and one cancel template. A global mass cancel builds every cancel in layout A, so the
       exchange cannot parse those for layout B and the orders stay live.
     - high
     - One cancel image and cancel template per layout (four), selected by the ``LAYOUT`` of the
       order's session. The same field restricts template matching to the session's layout.
     - Template matching by layout runs in ``gate_random_1`` to ``gate_random_3`` with two
       layouts. Mass cancel not built yet. Planned: a global mass cancel over sessions of both
       layouts, each cancel parsed in its own layout.
   * - R2
     - One bit flips in a scope-list link of session 5, which holds 1,000 live orders. The walker
       either stops after three cancels or follows a bad link into another list or a loop.
     - high
     - On a link or head parity error the event is logged and the pass is completed by a scan of
       every order-store slot for live orders in scope.
     - Not built yet. Planned: parity injection on a link during a scoped pass.
   * - R3
     - Order X with a replace R1 in flight is fully filled and deleted. A new order reuses ID X and
       its replace R2 reserves 500. The late reject of R1 matches the new X and clears R2, so the
       gate reserves 10 while the exchange holds 500.
     - high
     - An order that ends with a replace pending keeps its key, marked ended and with zero
       reservation, until the replace is acknowledged or rejected. Reuse of the ID is rejected as a
       duplicate until then.
     - Not built yet. Planned: the case above as a directed test.
   * - R4
     - Session 0 with 60,000 live orders is being cancelled when the host kills accounts one by one
       with mass cancel. A bounded request queue either delays the kill write or drops the request.
     - high
     - One pending-pass bit per global, session and account scope, so a kill write always takes
       effect at once and no request is lost.
     - Not built yet. Planned: 4,096 account kills with mass cancel during a long pass.
   * - R5
     - Under full load a mass cancel of ten orders leaves 60 released beats in the egress FIFO. It
       never drains afterwards, so every later order leaves after 92 cycles.
     - high
     - A new message starts only while the egress FIFO is empty. Any backlog from a stall or cancel
       insertion therefore drains before the next message, and latency returns to 32.
     - ``gate_latency_recovery`` (egress stalls of 1, 7 and 40 cycles under full load, then exact
       32-cycle latency for every message admitted after the FIFO drains).
   * - R6
     - Session 1 is killed with mass cancel while other sessions keep released messages waiting.
       Each cancel must wait 8 cycles from the previous one and then a released message goes first,
       so cancels leave every 12 cycles or more.
     - high
     - Cancel k of a pass is due at the pass start + 8k, and due cancels take the next boundary
       ahead of released messages, back to back when overdue.
     - Not built yet. Planned: mass cancel under full load measuring the interval.
