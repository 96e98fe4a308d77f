Design Review
=============

The design plan, from which the interface specification was written, was reviewed before design
work in an independent review that worked from the requirements and the plan alone. Each fault
below was shown with a concrete failing case and fixed in the plan, and the fix is part of the
interface specification. A second review of the plan added the cases marked R. In every table the
last column names the tests and runs that reach the case and says plainly where a named test does
not reach it. Every test it names is in the test list that CI runs.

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
     - ``gate_egress_stall`` (a stall of 1 and of 9 cycles at every beat position of messages of
       six lengths from 32 to 192 bytes),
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
     - ``gate_report_load`` (orders at 6, 7 and 8 cycle spacing, reports at full rate, a host
       position write under that load), the sequencer's queue and wait assertions, and the
       sequencer unit test.
   * - DR3
     - Session 9 is killed with mass cancel while 63 sessions keep the egress full. No message
       boundary ever finds no released beat waiting, so no cancel goes out.
     - high
     - A due cancel takes the next message boundary ahead of released messages, and the released
       beats wait in the egress FIFO. The ingress credit does not count waiting cancels. A new
       message starts only on an empty egress FIFO (R5), and while cancels flow the audit unit keeps
       room for their records. During a pass the ingress therefore takes only what the egress and
       the audit stream leave (T2), as Ortona-PTR, Known issues states.
     - ``gate_cancel_rate`` (session, account and global passes beside 48-byte orders back to
       back on the other sessions, the cancel interval measured, nothing lost), the egress and
       cancel-path unit tests.
   * - DR4
     - 30,000 live orders, of which account 9 holds 3. An occupancy scan visits 13,800 buckets to
       find them, far from one cancel per 8 cycles.
     - high
     - Per-session and per-account doubly linked lists of live order slots. A scoped pass follows
       its list, and a global pass follows every session list.
     - ``gate_cancel_rate`` and ``gate_cancel_requests`` (scoped and global passes over thousands
       of live orders at default sizes), ``gate_cancel_cursor`` (a session pass over 600 orders,
       with a fill or a cancel confirm, in turn, for every twentieth order from the thirtieth,
       timed 140 to 60 cycles before its cancel is due, around the walker's visit, each order
       that is not deleted cancelled in the planned order and a deleted one at most once), the
       walker unit tests. ``gate_cancel_cursor`` does not itself check that a delete met the
       cursor. The cover point ``ptg_walk_cover.cursor_order_leaves`` records that case, and the
       Test Plan lists ``gate_cancel_cursor`` among the tests that reach it.
   * - DR5
     - 16,384 four-way buckets overflow from about 6,600 random live keys, and about 20% of orders
       are rejected with BOOK_FULL at 65,536.
     - high
     - Orders live in 65,536 slots from a free list, indexed by a two-choice table of 2 x 8,192
       buckets of eight ways. The interface specification (Open-order book) states the probability
       of a BOOK_FULL reject at 65,536 random keys.
     - ``gate_book_full`` (``make book-full``): 65,536 new orders with random keys at default
       sizes, every verdict equal to the model, any reject other than ``BOOK_FULL`` an error, and
       the ``BOOK_FULL`` count printed. ``make book-full-rate`` estimates the probability from the
       insertion rule.
   * - DR6
     - A replace ack commits and a partial fill of the same order 6 cycles later releases at the old
       price from its prefetch. A replace committing 3 cycles after a fill computes its increase
       from the pre-fill open quantity.
     - high
     - A fill computes both notionals before C0 and selects one in C0, by the price the order
       then holds. A replace's increase is formed in the window from forwarded values.
     - ``gate_replace_ack_fill`` (replace ack then fill 2 to 8 cycles later, and fill then replace
       2 to 8 cycles later) and ``gate_fill_replace_race`` (fill 2 to 8 cycles before and after a
       replace in flight), each with the order state read back.
   * - DR7
     - A kill with mass cancel is written in cycle 1000. An order of that scope with c0 = 1003 is
       released and inserted at 1028, after the walker passed it, or its cancel leaves before it.
     - high
     - A pass starts no earlier than w + 36 and only once every message with c0 <= w + 3 has left
       the egress or, rejected, was dropped (T11).
     - ``gate_cancel_window`` (in-scope orders at c0 = w - 26 to w + 6 around the kill write, each
       released one cancelled exactly once after it has left the egress), the kill unit tests
       (every pass offer checked against a model of the start rule) and the walker unit tests.
   * - DR8
     - Two replaces of one order 6 cycles apart. The second overwrites the pending values and
       releases a decrease at send, and the gate under-reserves from then on.
     - high
     - At most one replace pending per order. A second is rejected with REPLACE_PENDING.
     - ``gate_replace_pending`` (a second replace before the first one's answer, and after its
       ack or its reject).
   * - DR9
     - A pair is bought and fully filled, then sold and fully filled. The live count never drops on
       a fill to zero, so the flat pair is never freed and its bucket fills with dead entries.
     - medium
     - Every delete of a book entry decrements the pair's live count, and a flat entry is freed in
       that commit.
     - ``gate_position_live_counts`` (repeated full fills on pairs of one bucket, live counts read
       back) and ``gate_position_full`` (a full bucket, then freed by full fills and accepted).
   * - R1
     - Sessions 0 to 31 use layout A and 32 to 63 layout B, but the active bank holds one cancel
       image and one cancel template. A global mass cancel builds every cancel in layout A, so the
       exchange cannot parse those for layout B and the orders stay live.
     - high
     - One cancel image and cancel template per layout (four), selected by the ``LAYOUT`` of the
       order's session. The same field restricts template matching to the session's layout.
     - ``gate_cancel_layouts`` (a global pass over sessions of layouts 0 and 1 from the layout
       files and layout 3 on sessions 56 to 59, with partial fills and pending replaces, every
       cancel parsed by the exchange model in its own layout and no order live once the exchange
       has confirmed them), the cancel-builder unit tests. Template matching by layout runs in
       ``gate_random_1`` to ``gate_random_3`` with three layouts (0 and 1 from the layout files, and
       a random layout 2 on sessions 60 to 63).
   * - R2
     - One bit flips in a scope-list link of session 5, which holds 1,000 live orders. The walker
       either stops after three cancels or follows a bad link into another list or a loop.
     - high
     - On a link or head parity error the event is logged and the pass is completed by a scan of
       every order-store slot for live orders in scope.
     - ``gate_cancel_list_parity`` (a link parity bit flipped in the RAM model during a scoped pass,
       every order in scope still cancelled, the event logged as table 13), the walker unit test.
   * - R3
     - Order X with a replace R1 in flight is fully filled and deleted. A new order reuses ID X and
       its replace R2 reserves 500. The late reject of R1 matches the new X and clears R2, so the
       gate reserves 10 while the exchange holds 500.
     - high
     - An order that ends with a replace pending keeps its key, marked ended and with zero
       reservation, until the replace is acknowledged or rejected. Reuse of the ID is rejected as a
       duplicate until then.
     - ``gate_ended_pending_duplicate`` (an order with a replace pending ended by a full fill and,
       in a second round, by a cancel confirm, a new order on its ID rejected with ``DUPLICATE`` and
       a cancel with ``UNKNOWN_ORDER`` until the replace reject or ack deletes it, then the ID
       accepted, the order state read back at each step), and the book unit test.
   * - R4
     - Session 0 with 60,000 live orders is being cancelled when the host kills accounts one by one
       with mass cancel. A bounded request queue either delays the kill write or drops the request.
     - high
     - One pending-pass bit per global, session and account scope, so a kill write always takes
       effect at once and no request is lost. The request queue that T16 added spills into an
       overflow set when full, so it loses no request either.
     - ``gate_cancel_requests`` (3,000 account and session kills with mass cancel during a long
       global pass, every pass served in the specified order), the kill selector assertions.
   * - R5
     - Under full load a mass cancel of ten orders leaves 60 released beats in the egress FIFO. It
       never drains afterwards, so every later order leaves after 92 cycles.
     - high
     - A new message starts only while the egress FIFO is empty. Any backlog from a stall or cancel
       insertion therefore drains before the next message, and latency returns to 32.
     - ``gate_latency_recovery`` (egress stalls of 1, 7 and 40 cycles under full load, then exact
       32-cycle latency for every message admitted after the FIFO drains) and
       ``gate_cancel_latency_recovery`` (an account pass of ten orders under full load of 48-byte
       orders, then exact 32-cycle latency for every message admitted in the 3,000 cycles after the
       FIFO drains). The egress checker's ``credit_is_fifo_empty`` and the framer checker's
       ``ready_needs_permission`` assert the start rule in every test, the cancel tests included.
   * - R6
     - Session 1 is killed with mass cancel while other sessions keep released messages waiting.
       Each cancel must wait 8 cycles from the previous one and then a released message goes first,
       so cancels leave every 12 cycles or more.
     - high
     - Cancel k of a pass is due at the pass start + 8k, and due cancels take the next boundary
       ahead of released messages, back to back when overdue.
     - ``gate_cancel_egress`` (due and overdue cancels against the egress, departures predicted
       beat by beat) and ``gate_cancel_rate`` (the interval under load).

Review of the state-core plan
-----------------------------

The state-core plan (the state sections of the interface specification and the State Core Design)
was reviewed in the same way before its RTL was written. The faults below were shown with
failing cases and fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A fill commits 3 cycles before an order on the same account. Its apply arrives in the cycle
       before the order's C0, after the order's prefetch was corrected, so the order sees the
       exposure before the fill.
     - high
     - The last correction stage before C0 takes the candidates of an operation 3 cycles earlier
       under that cycle's apply, as C0 does for the one 2 cycles earlier.
     - Exposure unit test (every distance from 2 to 8 on one account and on one position bucket,
       and a report and an order on one account 2 cycles apart in both orders),
       ``gate_report_order_spacing`` (a cancel confirm and a fill 2 to 8 cycles before and after
       an order on their account and pair), ``gate_same_key_spacing`` (orders on one key 6 and 12
       cycles apart, and a cancel confirm and a new order on its key 2 to 8 cycles apart in both
       orders). The book unit test aims reports at keys changed shortly before, but it does not
       check that every distance from 2 to 8 occurs on one key.
   * - S2
     - 65,536 live orders on one pair take a 16-bit live count to zero while the net position is
       zero, and the pair is freed with every order live.
     - high
     - The live count is kept modulo 2^16 and a pair is freed only in a commit that ends one of its
       orders.
     - ``gate_live_count_wrap`` (every slot of the book at default sizes on one pair, its live
       count read back as zero and the pair still held). The exposure unit test checks the
       freeing rule against its model, which frees only with an ending order, but its book is far
       too small to wrap the live count, so it does not reach this case.
   * - S3
     - An unlink reads a bad link and writes its neighbours with good parity, so a later pass meets
       no error and misses an order in scope.
     - high
     - A list parity event marks the lists untrusted until reset, and every later pass scans the
       order store.
     - Scope-list unit test (the sticky flag), ``gate_cancel_list_parity`` (a later pass scans).
   * - S4
     - A report's key is deleted and reinserted by a new order between the report's prefetch and
       its commit, and the report is applied to the old order's account.
     - high
     - The book counts such a report as unknown, as the specification allows for a report that
       races its own order, and exposure and position assert that the account, pair and side
       match.
     - ``gate_race_reinsert`` (54 cases). An unrelated order moves the ending report's commit by 0
       to 3 cycles, the racing report follows it by 6 to 10 cycles, and the new order commits in
       every cycle that the commit rules leave between the two report commits. Each case is shown to
       fall in the window from the cycles the drivers recorded, the commit rules and the prefetch
       deadline of r_sched + 16 that the book checker asserts, and a case outside it fails. The
       specification lets the gate apply the racing report to the new order or count it in
       ``REPORTS_UNKNOWN``, and the test accepts both. It learns the outcome from the counter and
       then reads back the new order's state and the old order's slot, exposure and position, which
       would show a fill, cancel confirm or order reject applied to the old account. Of the 54
       racing reports, 26 are of kinds that change no state when applied (new ack, cancel reject,
       replace ack and replace reject without a pending replace), so for them only the counter tells
       the outcome. In the runs so far all 54 reports were counted unknown, so no applied report of
       this case has reached the checker assertions of exposure and position. The test cannot tell
       from the ports why the book counted a report unknown. ``book_1`` and ``book_2`` reach the
       related race in which a report that found no order at its prefetch meets an insert of its
       key.
   * - S5
     - A fill on an order with a pending replace chains a subtract and a compare after the apply
       multiplexer in the book's C0, about 3.9 ns.
     - medium
     - The compare is formed by the sign of a carry-save difference beside the subtract, and the
       candidate side is computed a cycle earlier, so the apply multiplexer in C0 selects between
       finished results.
     - ``make synth`` and ``make sta`` (no failing endpoint after synthesis, without placement,
       in the run given in Ortona-PTR, Measured results, see also Known issues).
   * - S6
     - A host write with injected parity is forwarded to an order 2 cycles later without its parity
       error, and a repairing write leaves a stale one.
     - medium
     - Candidates and history entries carry the parity state with the data.
     - Exposure unit test (operations 2, 3 and 6 cycles after injected and after repairing writes
       of tables 7 and 8). ``gate_state_parity`` injects and repairs an exposure and a position
       entry, but its order and report follow the write only once it has settled, so it does not
       reach the forwarding of this case.
   * - S7
     - A replace ack of an ended order with its pending bit still set reserves the pending values
       for an order being deleted.
     - medium
     - A reply to an ended order has old and new reservation zero and only deletes it.
     - ``gate_ended_pending_duplicate``, book unit test.
   * - S8
     - With an all-ones notional limit a 64-bit exposure sum wraps and releases an order.
     - medium
     - The exposure compare is exact.
     - Exposure unit test (open values next to the wrap under all-ones limits).
   * - S9
     - An order for account 4105 with account 9 killed could read account 9's kill bit.
     - medium
     - The account kill counts only with ``ACCOUNT`` present and in range.
     - Checks unit test, ``gate_kill_account_range`` and ``gate_kill_account_range_default`` at
       256 and 4,096 accounts (with an account killed, new orders on both layouts whose
       ``ACCOUNT`` aliases it beyond the table up to the field's width, and a replace of its live
       order with an alias, are rejected with ``FIELD``, as are orders of a template without
       ``ACCOUNT``).
   * - S10
     - A report-raised kill and a host clear of the same bit take effect in one cycle.
     - medium
     - The write is applied first and the raise last.
     - Kill checker assertions that a global raise leaves the global kill set, and that an
       account raise leaves its account's kill set in the register view one cycle later and in
       the pipeline view when it leaves the line. The control unit test raises the kill in the
       cycle in which the ``KILL_CONTROL`` clear of the same bit is accepted, for the global kill
       and an account kill, each set and clear before. It checks that the kill unit took both in
       that cycle, that in every cycle up to w + 30 the bit keeps its old value before w + 4 in
       the registers and w + 18 in the pipeline and reads set from then on, and that
       ``IRQ_STATUS.KILL`` sets. The kill unit test runs the same four cases, one of them a clear
       with ``MASS_CANCEL``. It checks that a visit counts the raised kill only after the request
       of cycle w is released, and that the clear with ``MASS_CANCEL`` and the raise cause
       exactly one account pass.
   * - S11
     - A free-list word flips and a new order overwrites a live order's slot.
     - medium
     - Free-list entries carry parity, and a bad entry is dropped and logged as table 14.
     - Book unit test (free-list words spoiled in the RAM model), ``gate_free_list_parity`` (a
       word spoiled through a checker bound into the free list, the slot lost until reset and the
       event logged as table 14).
   * - S12
     - Two parity events in one cycle leave the count and the logged table open.
     - medium
     - Every event counts, and the logged one is chosen by a fixed order of sources.
     - Control unit test (six sources in one cycle, the count and the logged event checked),
       ``gate_parity_together`` (host reads of a bad account entry started from 8 cycles before to
       40 cycles after the first beat of an order on a bad instrument entry, ``PARITY_COUNT``
       checked, the logged event only for the first order).
   * - S13
     - Parity injection reaches only host-writable tables, so errors in the book, the lists and the
       free list cannot be made at the ports.
     - low
     - None. Unit tests force those errors in the RAM models.
     - Book and scope-list unit tests.


Review of the throttle and mass-cancel rules
--------------------------------------------

The rules for throttles, the ratio window, mass cancel and the report-side shadow hold were
reviewed in the same way after they were written. The faults below were shown with failing cases.
Where the fix column names no change, the specification states the behaviour as it stands, and
the Known issues section of Ortona-PTR lists the cases that limit the block (T8 here and W4
below).

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - The audit sink stalls. A message is admitted with exactly one spare audit place, and a
       cancel record built in the next cycle takes that place, so the message's verdict record has
       nowhere to go.
     - high
     - A cancel is built only when its record fits beyond the records kept for the messages in the
       pipeline, and the pass waits otherwise.
     - Egress and cancel-path unit tests (audit stalls with cancels and with order messages).
       ``gate_cancel_audit_stall`` starts a pass against a full audit FIFO and a stalled sink and
       checks that no cancel is built, counted or sent until the sink moves, but it does not admit
       a message with exactly one spare audit place. ``gate_cancel_rate`` keeps the audit stream
       ready. ``gate_cancel_random_1`` and ``gate_cancel_random_2`` slow the audit stream in
       rounds drawn at random, but do not require such a round.
   * - T2
     - With 48-byte orders back to back, order records need five audit beats in six and cancel
       records five in eight, so a pass cannot keep one cancel every 8 cycles without slowing the
       ingress.
     - medium
     - While cancels flow, the ingress keeps room for four cancel records in the audit FIFO, so the
       ingress takes what the audit stream leaves. The rates are stated in the specification.
     - ``gate_cancel_rate`` (one cancel every 8.000 cycles beside killed orders at the full
       ingress rate).
   * - T3
     - A session kill with mass cancel is cleared and the global kill is set without it. A pass
       visits an order released just before the global kill and cancels it before the order has
       left the egress.
     - medium
     - The walker counts a kill only once the write or raise that started its current run has
       been released by the pass-request rule (w + 36 and the drain of every message with c0 <=
       w + 3), and a clear counts at once.
     - Kill unit test (``kill_1``, the T3 sequence with an order of c0 = w + 2 still in the
       egress, and visits checked against a model under a stream of writes),
       ``gate_cancel_release_race`` (the T3 sequence at the top level, no cancel ahead of its
       order at the egress).
   * - T4
     - An order under the cursor ends with a replace pending and leaves its lists without being
       deleted. The walker follows its stale link into another list.
     - medium
     - The cursor moves when the order under it leaves its lists, in the same commit.
     - Walker unit tests (ends at the cursor and at the next order, a quarter of them with the
       order kept as ended). ``gate_cancel_cursor`` ends orders at the cursor only by fills and
       cancel confirms without a pending replace, so it does not reach the ended order of this
       case.
   * - T5
     - One flipped bit in a throttle entry rejects every new order of that session or account with
       ``PARITY`` until reset, and drops its fills.
     - high
     - Tables 10 and 11 are host-writable, each write a commit of its own at w + T_H.
     - Throttle, sequencer and control unit tests (writes under load, a bad entry repaired),
       ``gate_throttle_tables``.
   * - T6
     - A slow scan makes every later cancel overdue, so they leave back to back.
     - medium
     - None. Overdue cancels leave at the walker's visit rate, and the first cancel of a pass
       starts its clock.
     - ``gate_cancel_egress`` (cancels made overdue by egress stalls leave back to back). No test
       makes them overdue by a slow scan.
   * - T7
     - ``WINDOW_SHIFT`` is raised. The stored window is then above every later window, and the
       account is rejected with ``RATIO`` until reset.
     - medium
     - A message starts a new window whenever its window differs from the stored one.
     - Throttle unit tests (a shift raised during a run), ``gate_ratio_window``.
   * - T8
     - A report stops in mid-message and never ends, so the report-side shadow hold and
       ``TABLE_BUSY`` never end.
     - medium
     - None to the RTL. A limit on report gaps would drop slow exchange reports, and releasing the
       hold early would apply a report with entries of both banks. The specification now states
       that the report part of the hold has no time limit, that a banked write waits with
       ``TABLE_BUSY`` and ``SHADOW_HOLD`` set, and that register, kill, commit and other table
       accesses do not wait, while a further table command answers ``SLVERR`` as for any busy
       access.
     - Control unit test (a report held for several thousand cycles across two commits),
       ``gate_report_hold_commit``, ``gate_report_hold_two_commits``, and the held-write tests
       ``gate_held_write_staging`` and ``gate_held_write_staging_two_commits`` (a banked write held
       by a report), ``gate_held_write_order_hold`` and ``gate_held_write_hold_edge`` (held by the
       order-side hold alone).
   * - T9
     - "First beat before the commit" can be read as before w, while the bank flips at w + 4.
     - medium
     - The hold covers every report whose first beat came before w + 4.
     - Control unit test (report and commit timing cases), ``gate_shadow_hold_report``.
   * - T10
     - A pass over a scope without live orders has no defined end.
     - low
     - Such a pass ends without a cancel.
     - Walker unit tests (kills of sessions and accounts outside the traffic, drawn at random,
       whose passes must end).
   * - T11
     - Read literally, the drain waits for rejected messages to leave the egress.
     - low
     - The drain counts messages that left the egress or were dropped as rejected.
     - Egress unit tests (the drain strobe of every released and rejected message checked
       against the model), ``gate_cancel_window``.
   * - T12
     - The first cycle in which ``KILL_STATUS`` shows a pending pass is not given.
     - low
     - Pass pending reads set from w + 4 at the latest.
     - ``gate_cancel_window`` and ``gate_cancel_rate`` (``KILL_STATUS`` read in w + 4 after each
       write with ``MASS_CANCEL``). ``gate_cancel_requests`` reads it only after the last of its
       writes, so it does not reach this case.
   * - T13
     - A scan after a list parity error may or may not cancel again the orders the walk has
       already cancelled.
     - low
     - The scan skips the orders the pass has already cancelled.
     - Walker unit test, ``gate_cancel_list_parity``.
   * - T14
     - The GCRA sums wrap at 2^64, so near the wrap a bucket can pass or reject wrongly.
     - low
     - None. The wrap is stated, and model and RTL agree on it.
     - ``gate_throttle_wrap``.
   * - T15
     - The encoding of the cancel ``PRICE`` and of ``KILL_CONTROL`` scope 3 is open.
     - low
     - ``PRICE`` is the open price in ticks, unscaled, and scope 3 has no effect.
     - Cancel-builder unit tests (the ``PRICE`` field), ``gate_kill_scope_three`` (scope 3 writes
       with every kill clear and with every scope killed).
   * - T16
     - Kill writes with ``MASS_CANCEL`` arrive every second cycle. Each write restarts the age of
       the open bank, so no request is released while the writes go on, and a scope requested in
       two banks gets a second pass.
     - medium
     - A request queue of 32 places releases each request in max(r, p + 1), where r is the first
       cycle it is due and p the release of the request ahead, so it never waits for later
       writes. A full queue spills into an overflow set released with the rule of its newest
       request. A pass taken in cycle t serves every request of its scope released by t. The
       walker chooses from registered flags and the first group's bits of the cycle before the
       choice, so releases during the search do not restart it.
     - Kill unit tests (``kill_1``, ``kill_2``, ``kill_default``: writes every 2 to 10 cycles
       across scopes with drain stalls that fill the queue, every offer checked against a model),
       ``gate_cancel_kill_stream`` (every pass of such a stream predicted by the model).
   * - T17
     - A released kill view that enters a set at its release and a clear at once counts the set
       of a set, clear, set sequence when the first set is released after the clear, before the
       second set is due.
     - medium
     - The view counts only the set that started the current run, and a clear withdraws the
       earlier sets from the queue and the overflow set.
     - Kill unit tests (sets and clears of the same scopes in the stream).

Faults found in the mass-cancel walker after it was built are listed below with their failing
cases, in the same form.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - A global pass over 64 sessions that each hold one live order reads a head and a next link
       per session, about 10 cycles per visit, so the pass falls about 128 cycles behind its
       8-cycle clock.
     - high
     - The walker keeps the head of the next occupied session prefetched from the session head
       flops and loads it as its cursor at the end of a list, so every visit costs one next-link
       read (five cycles) whatever the shape of the lists.
     - ``cancel_gen_shapes`` (a builder that takes cancel k at the first + 8k, no cancel late, over
       64 sessions of one order, an account with one order in each session, session, account and
       global passes over a full book, a global pass that meets a bad session head and goes on as a
       scan, and the scan of a full book after a list parity error), ``gate_cancel_rate`` (the
       same list shapes at the top level, every cancel at exactly the first + 8k).
   * - W2
     - The walker reads an order-store entry with bad parity, builds a cancel from its data and
       logs nothing.
     - high
     - The order store flags a walker answer read from the RAM with bad parity. The order is
       skipped, and the error is a parity event of table 9 with the slot as index.
     - ``store_walk_1`` (the flag against stored parity flips and forwarded writes),
       ``cancel_gen_1`` to ``cancel_gen_3`` and ``cancel_gen_wide`` (no cancel from a bad entry,
       one event per bad read), ``gate_cancel_store_parity`` (session and account passes at the
       top level, event and count against the model).
   * - W3
     - A word of cancelled-slot marks with bad parity reads as none cancelled, so the scan after a
       list parity error cancels again the orders the walk has cancelled, and nothing is logged.
     - high
     - A mark word with bad parity counts as all marked and is a parity event of table 15 with
       the word number as index. The read-modify-write of a mark writes it back as all marked.
       The scan also skips the walked orders still in the visit queue and those marked after its
       read of their word.
     - ``cancel_gen_1`` to ``cancel_gen_3`` and ``cancel_gen_wide`` (mark words spoiled during
       walks and ahead of the scan, no order handed twice in a pass, one event per bad read),
       ``gate_cancel_marks_parity`` (a bad word in a walk and in a scan at the top level).
   * - W4
     - After a list parity error, a session or account pass over a full book scans every
       order-store slot at one slot per free order-store cycle, and only one slot in 8 to 64 holds
       an order of its scope, so the pass takes 25 to 230 cycles per cancel.
     - medium
     - None yet. The scan would need a record of live slots per scope that does not depend on the
       lists.
     - ``cancel_gen_scan_scope`` (known issue, expected to fail): the list shapes of
       ``cancel_gen_shapes``, then a session and an account pass over a full book after a list
       parity error, each of its cancels required by the first + 8k.

Faults found in the verification flow and in the size of the kill unit are listed below in the
same form. They change no rule of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - ``.ci/run`` on a clean clone pinned to two cores takes 2 hours 43 minutes (19,300 CPU
       seconds), past the 120 minutes that a CI run may take. The mutation run rebuilds a whole
       testbench for every row, and every build compiles the Verilator runtime again.
     - high
     - Every Verilator build compiles through ccache in the build folder, the mutation baseline is
       built as the test builds are, so a mutant recompiles only the files its fault changes, and
       the test, static, mutation and coverage phases share one jobserver.
     - ``.ci/run`` pinned to two cores, figures in Sign-off, CI time.
   * - F2
     - ``book_full_size`` runs past its 600 s time-out on two cores, most of it in a final host
       read of all 196,608 entries of tables 9 and 12, and the book testbench compiles without
       optimization because a task inlined at 40 call sites makes one 15 MB function.
     - high
     - The testbench does the work of a cycle in one process, so its builds compile with
       optimization. The final check compares every entry in the RAM models and reads the written
       entries and a random sample through the host port.
     - ``book_1``, ``book_2``, ``book_full_size``.
   * - F3
     - The pass side of the kill unit holds a copy of the 4,161 pending-pass bits only to keep the
       choice steady during the account search, and the walker's kill view compares the visited
       order's scopes with all 32 queue entries in the cycle before its result.
     - medium
     - The selector registers the global, session and group flags and the chosen group's word,
       and a pending bit is cleared only by a take, so the offered scope is still pending. The
       queue compares are registered a cycle earlier and corrected for the head release and the
       push of that cycle. The unit is split into the kill state and the pass requests.
     - ``kill_1``, ``kill_2``, ``kill_default`` (releases and takes racing a search),
       ``gate_cancel_kill_stream``, ``gate_cancel_release_race``, and the kill unit synthesized
       alone at default sizes by ``make synth-unit`` and ``make sta-unit`` (run as
       ``UNIT=ptg_kill`` before the flow's unit table named the units, which now gives ``kill``
       the reduced sizes).
   * - F4
     - The coverage exclusions are keyed by line number, so an edit above an excluded line moves
       the exclusion onto a real line without notice.
     - medium
     - Each exclusion is keyed by its file and the text of its line, and the report fails when an
       exclusion matches no line or more than one.
     - ``make coverage-report`` (a step of ``make ci``).
   * - F5
     - Mutant row m042 (the bank bit of the throttle's own account-table port) survives
       ``throttle_1``, because no unit reads that bit.
     - low
     - None in the RTL. The row is proved equivalent.
     - ``make mutants-equiv`` (run by ``make mutants`` in CI).

A read of the specification against the RTL found the fault below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - A parity event that met the write clearing ``PARITY_LOG`` was counted and set
       ``IRQ_STATUS.PARITY``, while the log stayed empty.
     - low
     - The event is logged after the clear, and the specification says so.
     - ``control_1``, ``control_2`` (event strobes swept around the clear, the log read back).

A review of the book RTL found the fault below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 33 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B1
     - After a run of free-list entries dropped for bad parity, the prefetch stage of the free list
       can be empty while slots are still stored or being read. A new order in that state took
       the slot freed in its own C0, which went to the RAM instead of the stage, and its pop two
       cycles later removed a different slot, so the freed slot stayed free while the order held
       it and could be given to a second order.
     - high
     - The free list flags that nothing is stored or being read, from its counters, and the book
       takes a slot freed in the C0 of a new order only with that flag set. Otherwise the order
       fails with ``BOOK_FULL``, and the specification says so. Without faults the flag is always
       set when the stage is empty.
     - ``free_list_drain`` (the book's commit timing modelled around the free list, runs of eight
       and nine bad entries at the full order rate, the second reaching the case, no slot held
       and free at once), ``make formal`` (the free-list proof asserts the flag whenever the stage
       is empty).
