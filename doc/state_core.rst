State Core Design
=================

The state core holds the open-order book, the account exposure and the position table, and applies
order-side messages, execution reports and host state writes to them in the serialization order of
the interface specification. It is built from one sequencer and one unit per group of tables,
joined by SystemVerilog interfaces, and every unit follows the same two-cycle commit window.
Port-visible behaviour is defined only in the interface specification.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Tables
     - Role
   * - ``ptg_sequencer``
     - none
     - commit schedule, apply decision, report counter strobes and report parity events (logged
       event chosen by ``ptg_parity_select``, shared with the verdict), kill raise
   * - ``ptg_book``
     - book index (``ptg_book_index``) and order store (``ptg_book_store``), each with a write
       queue (``ptg_shift_queue``), free list (``ptg_free_list``)
     - key lookup (``ptg_book_lookup``), report queue and fill notional (``ptg_book_report``),
       book checks, reservation arithmetic and report application (``ptg_book_commit``)
   * - ``ptg_scope_lists``
     - four link tables, account heads, session heads in flops
     - head insert and unlink of live orders, in commit order (``ptg_scope_lists_update``), walker
       read port and next-head prefetch (``ptg_scope_lists_walk``)
   * - ``ptg_exposure``
     - account exposure
     - ``EXPOSURE``, reserve and release per account side
   * - ``ptg_position``
     - position table
     - ``POSITION_FULL``, ``SHORT_SELL``, net position, open sell quantity, live count
   * - ``ptg_throttle``
     - account throttle (RAM), session TATs (flops)
     - ``SESSION_THROTTLE``, ``ACCOUNT_THROTTLE``, ``RATIO``, fill credits
   * - ``ptg_kill``
     - line of recent kill writes, kill bits of the pipeline and register views
     - ``KILL_CONTROL``, the register view from w + 4 and the pipeline view for c0 >= w + 4,
       kills raised by reports, the change flag of ``IRQ_STATUS.KILL``, the account kill of a
       walker visit
   * - ``ptg_kill_pass``
     - request queue, overflow set, pending-pass bits
     - request release, pass selection, the walker's kill view
   * - ``ptg_cancel_gen``
     - handed-slot marks (RAM)
     - the walker (list walk, order-store visit, scan after a list parity error)
   * - ``ptg_cancel_builder``
     - cancel buffer
     - cancel bytes from the image and template, due times, audit records of cancels

Commit window
-------------

Every operation has a commit cycle C0, at least two cycles after the previous one. An order-side
message commits in c25, the cycle in which its stateless pass bits arrive on ``ptg_check_if``.
Reports and host state writes commit in the cycles that ``ptg_sequencer`` picks, and it announces
each C0 on ``ptg_commit_if`` in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - before C0
     - Prefetch. Each unit reads the entries the operation will use, early enough for the RAM
       latency, and corrects them with every write applied after the read.
   * - C0
     - Each unit takes the candidates of the operation two cycles earlier (registered at the end of
       that operation's C1) when ``commit.apply`` is high in this cycle, and otherwise its own
       corrected prefetch. The book derives the old and new reservations. All of it is
       registered.
   * - C1
     - Each unit forms its checks, its candidate new entries and its ``ptg_result_if`` result,
       all registered.
   * - C0 + 2
     - The verdict (orders) or the apply decision (reports) is formed from the registered results,
       ``commit.apply`` carries it to every unit, and applied candidates are written or queued for
       the RAM. The book sends the list change of an applied operation on ``ptg_list_if``.

Because ``commit.apply`` is formed from registered results in the cycle in which the next
operation may be in C0, it selects that operation's inputs with a multiplexer and never waits. An
operation three cycles earlier has its ``commit.apply`` in the cycle before C0, so the last
correction stage before C0 takes its candidates in the same way. The writes of operations four or
more cycles earlier are already in the corrected prefetch. Candidates and forwarded entries carry
the parity state of the entry with the data (bad after an injected host write, good after any
other write), so that forwarding reports a parity error exactly when the RAM would. The exposure,
position and throttle units never write a candidate formed from an entry with bad parity, so the
error stays until a host write repairs the entry.

The units keep their writes in one of three ways:

* The exposure, position and account throttle stores (``ptg_exposure_store``) hold the RAM for a
  candidate in its C0 + 2, ahead of every read, and write it there when it is applied. The same
  write replaces the matching entries of the prefetches that wait in the store, so a read issued
  later finds it in the RAM. Of the reads, an order prefetch goes first, then a report prefetch,
  then a host read.
* The book index and the order store push applied writes into a short queue (``ptg_shift_queue``)
  and lay every queued write over the data of each read. A queued write goes to the RAM in a cycle
  without a lookup or host read. The book index serves an order read before a report read, and
  the order store the reverse, because there a report's prefetch deadline is the tighter one. The
  order store gives the walker only the cycles that nothing else wants.
* The scope lists keep a history of applied writes, which stays visible until every read issued
  before a write has returned.

Per six cycles no table sees more than four accesses from orders and reports, so the queues drain.

Apply
-----

``ptg_sequencer`` forms ``commit.apply`` in C0 + 2:

* an order-side message is applied when the verdict releases it,
* a report is applied when it is valid, the book found its order and did not mark it unknown, and
  no unit found a parity error in an entry it uses,
* a host write is always applied.

For a report, the book's parity error counts whenever the report is valid, and the exposure,
position and throttle errors count only when the book did not mark the report unknown. The
throttle error is that of a fill with ``RATIO_EN``, in its account throttle entry or in the account
config entry it reads for the ratio fields. A report not applied for parity raises the global kill
(bad book entry) or the kill of the order's account, and is counted in ``REPORTS_INVALID``. A valid
report without a parity error that the book marks unknown is counted in ``REPORTS_UNKNOWN``. All
report counts are raised from these results in C0 + 2, after the commit. A report with an
extraction fault still takes its commit slot and is counted there in ``REPORTS_INVALID``, and
every other report is counted in ``REPORTS_BY_KIND`` by the kind that the book carries to C0 + 2.

Timeline of an order-side message
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - c14
     - keys on ``ptg_record_if``, hashes of the book key and the position key
   * - c15 to c22
     - book index buckets, then the found order's order-store entry, the position bucket and the
       exposure entry are read and corrected
   * - c18
     - account config limits on ``ptg_config_if``
   * - c25
     - C0, with the stateless fields and the notional on ``ptg_check_if``
   * - c26
     - C1
   * - c27
     - verdict from the stateless and state fail vectors, ``commit.apply``

Timeline of a report
--------------------

Cycles of a report are counted from r_sched, the cycle in which the interface specification
schedules it. Its keys and fill quantity arrive on the report ``ptg_record_if`` in r_sched + 7 and
its validity in r_sched + 12. The book looks up the key, reads the order-store entry and sends the
order's account, instrument and side on ``ptg_prefetch_if`` no later than r_sched + 16, one strobe
per report in report order, so that the exposure and position units read their entries before the
report is ready in r_sched + 24. The book also forms fill quantity x abs(open price) and fill
quantity x abs(pending price) through two instances of ``ptg_mul_sat``. Two tags, set when the entry
is prefetched and moved by every later write of the entry, record whether the price held is still
the open price or the pending price that was multiplied, and C0 picks the product by them. Every
unit keeps the prefetched data of a report in a queue of ``REPORT_QUEUE_DEPTH`` entries and pops it
at the report's C0.

Beside the reports that find no order, the book marks a report unknown, as the specification
allows for a report that races its own order, when an insert of its key is applied after its
prefetch, or when a fill that leaves open quantity finds a price that is neither of the two
multiplied. The exposure unit asserts that the account and side, and the position unit that the
pair and side, on ``ptg_book_if`` of an effective report equal the ones it prefetched.

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Interface
     - Direction
     - Content and timing
   * - ``ptg_commit_if``
     - sequencer to units
     - ``c0``, ``source`` and ``host_table`` in C0, then ``apply_valid`` and ``apply`` in C0 + 2
   * - ``ptg_result_if``
     - each unit to verdict and sequencer
     - ``valid`` in C0 + 2 of every operation, the unit's fail bits (orders), parity error with
       its lowest table and index, and from the book for reports ``kind``, ``invalid``
       (extraction fault), ``unknown`` (no order to apply to, or a race with its own order) and
       the order's ``account``
   * - ``ptg_book_if``
     - book to exposure and position
     - in C1: the operation's kind, account, instrument, side, whether it is effective, the old
       and new reservation, whether it inserts or ends an order, and the filled quantity
   * - ``ptg_prefetch_if``
     - book to exposure, position and throttle
     - one strobe per report, whether its order was found, with the order's account, instrument
       and side
   * - ``ptg_list_if``
     - book to scope lists
     - insert or remove of one slot with its session and account, in C0 + 2 of an applied
       operation
   * - ``ptg_record_if``
     - extractors to units
     - keys and fields of a message or report, then its scaled price and, for a report, its
       validity
   * - ``ptg_check_if``
     - checks to book, exposure, position, throttle and verdict
     - stateless fail bits, fields and notional of an order-side message in C0
   * - ``ptg_config_if``
     - lookup to checks, exposure and throttle
     - instrument config, account config and reference price of an order-side message
   * - ``ptg_account_read_if``
     - throttle to lookup
     - ratio fields of one account config entry for a report, answered in request order within
       six cycles, with the parity of the whole entry
   * - ``ptg_kill_if``
     - kill to checks
     - kill bits for a message whose keys are ready in this cycle (c14)
   * - ``ptg_kill_host_if``
     - control and sequencer with kill
     - ``KILL_CONTROL`` writes and kills raised by reports into the kill unit, and from it the
       register view and the change flag for the status registers
   * - ``ptg_kill_state_if``
     - kill to its pass side
     - the write and raise of cycle now - 3 and whether each starts a run, the register view,
       pass writes not yet visible, and the account of a visit in one cycle with its kill in the
       next
   * - ``ptg_walk_kill_if``
     - kill pass side and walker
     - the offered pass and its take, the session and account of a visit and its kill three
       cycles later, pass progress for the status registers
   * - ``ptg_walk_list_if``
     - lists and walker
     - one head or next-link read answered four cycles after its issue, the unlink of the cycle
       with the links read for it, the occupied sessions, the head of the session named in the
       cycle before, the untrusted flag and the walker's parity events
   * - ``ptg_walk_order_if``
     - book and walker
     - one order-store read, answered in order with every commit applied and with a flag for an
       entry read from the RAM with bad parity
   * - ``ptg_cancel_order_if``
     - walker to builder
     - pass start and each order to cancel
   * - ``ptg_cancel_layout_if``
     - builder and control
     - the ``LAYOUT`` of one session with that layout's cancel image and cancel template,
       answered three cycles after the request
   * - ``ptg_drain_if``
     - egress to kill and its pass side
     - one strobe per order-side message, in message order, once it has left the egress or was
       dropped
   * - ``ptg_report_event_if``
     - sequencer to control
     - counter strobes in C0 + 2 of every report: ``extracted`` with the report's ``kind`` for
       ``REPORTS_BY_KIND``, ``unknown`` for ``REPORTS_UNKNOWN`` and ``invalid`` for
       ``REPORTS_INVALID``
   * - ``ptg_table_if``
     - table access to each unit
     - host reads and writes, one at a time. A write to the exposure, position or a throttle
       table is committed through the sequencer, whose ``monitor`` port sees the request.

Reservation arithmetic
----------------------

The book sends the old and new reservation of the order in C1 rather than a difference, so that
exposure and position form R - old + new and the limit compare with one carry-save step and one
adder each. The book derives them in C0 from the corrected entry:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Operation
     - Old (quantity, notional)
     - New (quantity, notional)
   * - new order
     - 0, 0
     - q, n of the message
   * - replace
     - open values
     - max(open, q), max(open notional, n)
   * - fill of f, f < open
     - reservation
     - open - f and open notional - f x abs(price) (not below zero), with max against the
       pending values while a replace is pending
   * - fill of f >= open, cancel confirm, order reject
     - reservation
     - 0, 0
   * - replace ack with a replace pending
     - reservation
     - pending values
   * - replace reject with a replace pending
     - reservation
     - open values
   * - replace ack or reject of an ended order
     - 0, 0
     - 0, 0 (the order is deleted and the operation is not effective)

The reservation of a live order is (rq, rn) as the specification defines it. Every other operation
is not effective and changes no reservation.

Throttles
---------

``ptg_throttle`` follows the commit window of the exposure unit. The account entry is read through
the same store module as the exposure (``ptg_exposure_store``), and the 64 session TATs sit in flops
with parity. Everything that does not depend on state is formed before C0: now + L and now + I for
both buckets, the window number now >> ``WINDOW_SHIFT`` and ``BASE_ALLOWANCE`` + ``FILL_RATIO``. C1
holds one 64-bit compare or add per path, the conformance compares, TAT + I beside the precomputed
now + I, the window compare and the credit arithmetic, with the candidates picked by multiplexers.

A fill needs the ratio fields of its order's account. The book's prefetch strobe names the account
by r_sched + 16, and with ``RATIO_EN`` the throttle unit reads the account config of every report,
in the bank of the report's first beat, through a report-side port of the lookup
(``ptg_account_read_if``). The lookup takes the account RAM in a cycle without an order read and
answers by r_sched + 22, ahead of the report's C0.

Mass cancel
-----------

Every ``KILL_CONTROL`` write that sets a kill or asks for a pass, and every kill raised by a
report, takes a place in the request queue of ``ptg_kill_pass``. The queue holds 32 requests in
write order, each with its age and the count of messages started by w + 3. Only the oldest
request is compared with the drain count (``ptg_drain_if``), so one comparator serves the queue,
and a released request with ``MASS_CANCEL`` sets its scope's pending-pass bit. A set that finds
its kill clear starts a run, the span in which that kill then stays set, and a clear withdraws the
waiting sets of its scope. A full queue spills into one overflow set.

``ptg_kill`` keeps the kill state and ``ptg_kill_pass`` the requests, joined by
``ptg_kill_state_if``. The account kill of ``ACCOUNT_KILL_STATE``, the account kill that a write
finds when it becomes visible and the account kill of a walker visit come from one function, which
corrects the account's pipeline bit with the line's writes from the oldest stage down to a given
one. Beside the pipeline account bits, the pass side keeps three vectors of one bit per scope
(4,161 bits at the default sizes):

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Vector
     - Content
     - Reason
   * - ``ready_scopes``
     - pending-pass bits
     - Every scope has its own pending bit, and any number of scopes can wait for the walker.
   * - ``overflow_pass``
     - scopes of the pass requests in the overflow set
     - The overflow set takes any number of requests while the queue stays full and releases them
       all in one cycle.
   * - ``overflow_set``
     - scopes whose run waits in the overflow set
     - The walker's kill view must name exactly the scopes whose runs are not yet released. A pass
       request need not start a run and a run need not ask for a pass, so the two sets cannot
       share a vector.

The pass selector keeps no full copy of the pending bits. In every cycle in which it is idle and
does not choose, it registers from the pending bits the global bit, the 64 session bits, one flag
per group of 64 account bits, the number of the first flagged group and that group's 64 bits. A
choice in cycle s thus reads the bits of cycle s - 1, and the selector holds these registers until
the walker takes the offer. It finds the first session in cycle s and the first bit of the group in
s + 1, so an account is offered in s + 3. A pending bit is cleared only by a take, so the offered
scope is still pending when it is taken, and a release during the search sets a bit that the next
choice reads.

The walker's kill view answers a visit of cycle c in c + 3 from the register view of c + 2.
``ptg_kill`` registers the visited account's kill in c + 1 with every write up to now - 3 applied.
``ptg_kill_pass`` compares the visit's session and account and the global scope with the 32 queue
entries in c + 1 and registers the result with the head entry kept apart. In c + 2 it drops the
head entry if it was released in c + 1, adds a run pushed or joined in c + 1, and reads the
overflow set. A clear in c + 1 also withdraws runs, which the registered result misses, but the
kill of that scope then reads clear in c + 2, and a raise in the same cycle starts a new run. The
view counts a kill only while no run of the visited order's global, session or account kill
waits.

``ptg_cancel_gen`` walks the scope's list through a read port of ``ptg_scope_lists``
(``ptg_scope_lists_walk``) and reads each visited order through a read port of the order store in
``ptg_book``, both at the lowest RAM priority. A next-link read takes five cycles from issue to the
next issue. Session heads are flops, so a session or global pass reads no head through the RAM port.
The walker takes the head of a session pass, and of each session of a global pass, from a prefetch.
The first occupied session above the one being walked is found from the vector of the session heads'
valid bits, and the lists unit answers its head from the flops one cycle later with the list change
of that cycle applied. At the end of a list the walker loads that head as its cursor in the same
cycle, so a session of one order costs five cycles and no list shape costs more than one next-link
read per visit. Only an account pass reads its head through the port, once, before its first visit,
and that read waits two cycles after the pass is taken so that its answer holds every list change
that arrived by then. The prefetch follows the occupied sessions of three cycles before and the
heads of two cycles before, so after a pass is taken the walker uses it only once eight cycles have
passed, when it holds every list change that arrived by the take. A prefetched head with bad parity
is read again through the port, which logs the error and switches the pass to the scan.

The lists unit hands every unlink of the cycle to the walker with the links it read for it, and the
walker applies it to its cursor, to its prefetched head and to the slot it has read as next, so an
order that leaves its lists under the cursor advances it. An order is handed to the builder when it
is live and not ended, belongs to the scope, and the walker's kill view above counts its session,
account or global kill at its visit. The first cancel of a pass is handed eight cycles after its
decision, because it starts the pass's 8-cycle clock and the later visits then have one interval
of margin against the wait for a free order-store cycle. It goes without the hold when the pass has
pushed its last visit and no other visit waits.

A parity error in a link or head read switches the pass to a scan of every order-store slot. The
walker records the slots it has handed over in a RAM of marks (64 slots a word with parity), so the
scan skips orders already cancelled in the same pass. The scan starts at once, while walked orders
still wait in the visit queue for the builder, so the pass keeps its clock across the switch. A
slot that is still in the queue as a walked order is skipped, and a walked order handed after its
mark word was read is added to an overlay of that word. A mark read waits until the queue of marks
is written. The scan reads one slot per free order-store cycle, so its interval depends on how
densely the live orders of the scope fill the order store (see Design Review, case W4).

The order store flags an entry that came from the RAM with bad parity (an entry forwarded from a
write in flight is always good). The visit queue skips such an order at its decision and holds it
until its parity event is taken. A mark word read with bad parity, in the read-modify-write of a
mark or in a scan read, is taken as all marked and raises an event of its own. The
read-modify-write then writes the word back as all marked, while a scan read leaves it as it is.
Both kinds of event are handed to the lists unit over ``ptg_walk_list_if``, which holds one in a
register and sends it on the lists unit's own parity source in the first cycle without a list
event, so no event is lost and none needs a new source in the control unit.

At the default sizes the four link tables are 65,536 words of 18 bits (a link and its parity) each,
in 2,048 x 39 macros that they fill only to 18 of 39 bits. They are not packed two words to a row,
because the macros have one port and no write mask and an unlink writes one link of each of two
different slots (the next link of the previous order and the previous link of the next one), so a
packed row would need a read of the other half before every such write, more port cycles than the
two-cycle commit window leaves.

``ptg_cancel_builder`` reads the session's ``LAYOUT``, the cancel image and the cancel template
through ``ptg_cancel_layout_if`` (three cycles, from the table access in ``ptg_control``),
overwrites the template's fields with the order's values byte by byte, and keeps up to four built
cancels. The due clock of a pass starts when its first cancel reaches the builder output, nine
cycles after the builder takes the order, and cancel k is due eight cycles apart from there.
``ptg_egress`` sends a due cancel at the next message boundary, ahead of released beats, which then
wait in the egress FIFO. The FIFO is empty whenever a message starts, so it never holds more than
the beats of the hold line and one message. The builder takes an order only when it has room for the
cancel and its audit record, so a stalled egress or audit stream holds the walker and nothing is
dropped. The audit stream carries five beats per record, so at the full ingress rate order records
alone take five beats in six. While cancels flow, the audit unit's ingress credit keeps room for
four cancel records (until 64 cycles after the last one), so a pass keeps one cancel every 8 cycles
and the ingress slows to what the audit stream has left.

