Ortona-PTR Interface Specification
==================================

Ortona-PTR is an inline pre-trade risk gate for one 25 Gb/s order-entry path. Every message on
the order ingress is delayed by exactly 32 cycles in a hold line while a fixed pipeline decides
its verdict. A released message leaves on the egress unchanged. A rejected message is dropped and
answered with a reject notice. Execution reports from the exchange update the open-order book,
the exposure tables and the positions. One clock (``clk``, 390.625 MHz) and one synchronous
active-low reset (``rst_n``) cover the whole block.

This document specifies what is seen at the ports and registers. It is the reference for the
transaction-level model and the tests. Where the RTL and this document disagree, this document
decides which is changed.

Conventions
-----------

A transfer on a valid/ready port happens in the cycle in which both signals are high at the rising
edge that ends the cycle. Cycles are numbered by the edge that ends them. For an order-side message,
c0 is the cycle in which its first beat is transferred and cn is the cycle c0 + n. A byte of a
beat is taken from ``tdata`` lane *j* = bits 8j+7 to 8j, and byte *k* of a message is lane k mod 8
of beat k div 8. All multi-byte register fields are little-endian in the host view.

Ports
-----

.. list-table:: Top-level ports of ``ptg_gate``
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 390.625 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_order_tvalid``, ``s_order_tready``
     - in, out
     - 1
     - Order ingress handshake (AXI4-Stream).
   * - ``s_order_tdata``
     - in
     - 64
     - Order ingress data.
   * - ``s_order_tkeep``
     - in
     - 8
     - Byte enables, lane 0 first.
   * - ``s_order_tlast``
     - in
     - 1
     - Last beat of a message.
   * - ``s_order_tuser``
     - in
     - 6
     - Session ID, sampled on the first beat.
   * - ``m_egress_tvalid``, ``m_egress_tready``
     - out, in
     - 1
     - Egress handshake to the TCP engine.
   * - ``m_egress_tdata``, ``m_egress_tkeep``, ``m_egress_tlast``, ``m_egress_tuser``
     - out
     - 64, 8, 1, 6
     - Released messages byte for byte and generated cancels. ``tuser`` is the session.
   * - ``s_report_tvalid``, ``s_report_tready``
     - in, out
     - 1
     - Execution-report ingress handshake.
   * - ``s_report_tdata``, ``s_report_tkeep``, ``s_report_tlast``, ``s_report_tuser``
     - in
     - 64, 8, 1, 6
     - Execution reports. ``tuser`` is the session of the order the report belongs to.
   * - ``s_ref_valid``, ``s_ref_ready``
     - in, out
     - 1
     - Reference-price update handshake.
   * - ``s_ref_instrument``
     - in
     - 16
     - Instrument of the update.
   * - ``s_ref_price``
     - in
     - 64
     - Signed reference price in ticks.
   * - ``m_notice_tvalid``, ``m_notice_tready``
     - out, in
     - 1
     - Reject-notice stream handshake.
   * - ``m_notice_tdata``, ``m_notice_tkeep``, ``m_notice_tlast``, ``m_notice_tuser``
     - out
     - 64, 8, 1, 6
     - Reject notices, three beats each, ``tuser`` the session.
   * - ``m_audit_tvalid``, ``m_audit_tready``
     - out, in
     - 1
     - Audit stream handshake.
   * - ``m_audit_tdata``, ``m_audit_tkeep``, ``m_audit_tlast``
     - out
     - 64, 8, 1
     - Audit records, five beats each.
   * - ``time_ns``
     - in
     - 64
     - Free-running time in nanoseconds, synchronous to ``clk``.
   * - ``s_axil_*``
     - in, out
     - 1 to 32
     - AXI4-Lite slave, 12-bit address, 32-bit data: ``awvalid``, ``awready``, ``awaddr``,
       ``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``,
       ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``, ``rready``,
       ``rdata``, ``rresp``.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled bits of ``IRQ_STATUS``.

``tkeep`` is all ones on every output beat except the last beat of an egress message, where it is
the input ``tkeep`` of that beat (or the cancel's length for a generated cancel).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MASS_CANCEL_EN``
     - 1
     - Mass-cancel generator present.
   * - ``AUDIT_EN``
     - 1
     - Audit stream present.
   * - ``RATIO_EN``
     - 1
     - Order-to-fill ratio window present.
   * - ``NUM_ACCOUNTS``
     - 4,096
     - Accounts, a power of two from 2 to 4,096 (the account part of the position key).
   * - ``NUM_INSTRUMENTS``
     - 65,536
     - Instruments, a power of two from 2 to 65,536.
   * - ``NUM_ORDERS``
     - 65,536
     - Order-store slots (live orders), a power of two from 8 to 65,536.
   * - ``NUM_POSITION_BUCKETS``
     - 2,048
     - Position-table buckets of eight ways, a power of two from 2 to 2,048.
   * - ``NUM_BOOK_BUCKETS``
     - 8,192
     - Book-index buckets per half, eight ways each, a power of two from 2 to 8,192.

With a feature parameter at 0 its logic is absent, its registers read as zero and ignore writes,
and its port stays idle (``tvalid`` low). The check it performs always passes. With ``AUDIT_EN`` = 0
the audit conditions of flow control always hold and generated cancels have no audit record. The
host tables are the same in every build, so with ``MASS_CANCEL_EN`` = 0 the cancel images
(table 3) can still be written, committed and read back, although nothing uses them.

Order ingress
-------------

A message is 1 to 192 bytes. Only its last beat may have a partial ``tkeep``, which must be
contiguous from lane 0 (``8'h01``, ``8'h03`` up to ``8'hFF``). ``tuser`` must stay constant from
the first beat to ``tlast``. Messages are not interleaved. An order-side message must arrive in
consecutive cycles from its first beat to ``tlast``, because its fields are captured on a fixed
schedule.

Flow control
~~~~~~~~~~~~

``s_order_tready`` is decided once per message, before its first beat, and then stays high until
``tlast`` is transferred, so the gate never stalls a message it has started. Between messages,
``s_order_tready`` is high in a cycle exactly when all of the following hold:

* the init sweep after reset has finished (``STATUS.INIT_DONE``, see Reset and init),
* at least 6 cycles have passed since the previous first beat (c0 + 6 or later),
* the egress FIFO was empty at the end of the previous cycle, so no released beat was waiting
  beyond its 32-cycle time,
* in the previous cycle, the notice FIFO and the audit FIFO could each take one record for every
  message then inside the pipeline plus one more,
* when generated cancels were built in the previous cycle or earlier and their records were not yet
  written, the audit FIFO could also take one record for each of those cancels plus one more in that
  cycle,
* while generated cancels flow (a cancel waited to be built in the cycle before the previous one, a
  cancel record was waiting in the previous cycle, or a cancel record was written in one of the 64
  cycles before it), the audit FIFO could also take four more records in the previous cycle, and a
  cancel record was written in that cycle if one was waiting.

Messages of five beats or fewer (up to 40 bytes) are therefore followed by a low
``s_order_tready`` until c6, and from six beats (41 bytes) up the ingress can run at the full beat
rate. The FIFO rule returns the egress to the exact 32-cycle latency after any stall or cancel
insertion, at the price of holding new messages back until the waiting beats have left.

The notice FIFO holds 8 records and the audit FIFO 16. A message is inside the pipeline from c2 to
c27, the cycle of its verdict. Its audit record, and for a rejected message its notice, is written
in c27, and a record is in its FIFO from the cycle after it is written to the cycle in which its
last beat is transferred. A cancel record waits from 9 cycles after its cancel is built to the
cycle in which it is written. The oldest waiting record is written in the first cycle without an
order verdict in which the audit FIFO can take one record for every message inside the pipeline
plus two. Because a cancel is built only with room for its record (see Kill and mass cancel), that
is the first cycle without an order verdict.

Framing faults
~~~~~~~~~~~~~~

The following are framing faults. A message with one is rejected with ``FRAMING`` (the notice byte
count is 0), and none of its beats leaves on the egress.

* a cycle between the first beat and ``tlast`` with ``s_order_tvalid`` low (a gap),
* a beat whose ``tuser`` differs from the first beat's,
* a 24th beat (192 bytes) without ``tlast``,
* a beat without ``tlast`` whose ``tkeep`` is not ``8'hFF``, or a last beat whose ``tkeep`` is
  zero or not contiguous from lane 0.

After a fault the gate keeps ``s_order_tready`` high and discards beats until ``tlast``. The next
message may start after that ``tlast`` once the flow-control conditions hold. A faulted message
still has a commit cycle at c25 and a verdict at c27.

Timing
~~~~~~

Every beat of a released message leaves in order, unchanged, with ``m_egress_tuser`` equal to its
session. Let beat *b* be transferred on the ingress in cycle t(b). It is presented on the egress
from cycle max(t(b) + 32, d(p) + 1), where d(p) is the departure cycle of the previous egress beat
*p*, and it departs in the first such cycle in which ``m_egress_tready`` is high. Without egress
stalls and generated cancels, every released beat therefore leaves exactly 32 cycles after it
arrived. ``m_egress_tvalid`` never falls before the beat is taken.

Order pipeline
--------------

A fixed pipeline decides the verdict of every order-side message in c27, while the message waits
in the hold line. The table gives the cycles, counted from the message's first beat, in which the
pipeline samples its inputs and fixes its results.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - c0
     - ``time_ns``, session, active bank and kill state sampled
   * - c0 to c7
     - first 64 bytes captured, zero beyond ``tlast``
   * - c14
     - keys ready, kill of the message's account looked up as it stood at c0
   * - c15
     - instrument config, account config and reference-price entries read (see K_ref under
       Reference prices)
   * - c24
     - results of the checks that read no state registered, framing result known
   * - c25
     - commit cycle (see State and commit order)
   * - c27
     - verdict
   * - c32
     - first beat presented on the egress

The active bank sampled at c0 selects the templates, session config, instrument config and account
config entries used for the message. Order-side messages do not read the cancel images.

Templates and extraction
------------------------

No venue format is built in. Software loads up to 16 templates per direction into the template
tables. Each template lists its type field, its kind and up to eight fields by byte offset within
the first 64 bytes, width, and endianness. The window of a message is its first 64 bytes, with every
byte past the last byte of the message read as zero.

Template match
~~~~~~~~~~~~~~

Template *i* of the message's direction matches when all of the following hold:

* ``VALID`` is set and ``KIND`` is a kind of that direction (0 to 2 for orders, 0 to 6 for reports),
* ``LAYOUT`` equals the ``LAYOUT`` of the message's session config entry,
* the type field (``TYPE_OFFSET``, ``TYPE_WIDTH`` + 1 bytes, ``TYPE_BE``) lies within the message,
  that is ``TYPE_OFFSET + TYPE_WIDTH + 1 <= min(byte count, 64)``,
* the type field read as an unsigned number equals ``TYPE_VALUE``.

The lowest-numbered matching template is used. A message that matches none is rejected with
``TEMPLATE``.

.. list-table:: Kinds
   :header-rows: 1

   * - ``KIND``
     - Order template
     - Report template
   * - 0
     - new order
     - new ack
   * - 1
     - cancel
     - fill
   * - 2
     - cancel-replace
     - cancel confirm (solicited or not)
   * - 3
     - never matches
     - order reject
   * - 4
     - never matches
     - replace ack
   * - 5
     - never matches
     - replace reject
   * - 6
     - never matches
     - cancel reject
   * - 7
     - never matches
     - never matches

Fields
~~~~~~

Field descriptor *f* gives ``PRESENT``, ``OFFSET`` (0 to 63), ``WIDTH`` (bytes minus 1, so 1 to 8
bytes) and ``BE``. With ``BE`` set the byte at ``OFFSET`` is the most significant, otherwise the
least significant. Every field is read as unsigned and zero-extended to 64 bits, except the price,
which is sign-extended from its width. The descriptor index fixes the field's meaning.

.. list-table::
   :header-rows: 1

   * - f
     - Field
     - Use
   * - 0
     - ``ACCOUNT``
     - account, must be below ``NUM_ACCOUNTS``
   * - 1
     - ``INSTRUMENT``
     - instrument, must be below ``NUM_INSTRUMENTS``
   * - 2
     - ``CLORDID``
     - client order ID, 64 bits
   * - 3
     - ``SIDE``
     - the whole field value compared with ``SIDE_BUY``, ``SIDE_SELL`` and ``SIDE_SHORT``
       (zero-extended) in that order
   * - 4
     - ``QUANTITY``
     - order quantity, or fill quantity in a fill report, 1 to 2^32 - 1
   * - 5
     - ``PRICE``
     - signed price in wire units, scaled to ticks
   * - 6
     - ``LENGTH``
     - message length in bytes, checked against the byte count
   * - 7
     - ``LOCATE``
     - short-sell locate flag, set when non-zero

The scaled price is the wire price times ``PRICE_SCALE`` (unsigned 32-bit), saturated
symmetrically to plus or minus (2^63 - 1). A saturated price is a field error.

Required fields
~~~~~~~~~~~~~~~

A new order and a cancel-replace need ``ACCOUNT``, ``INSTRUMENT``, ``CLORDID``, ``SIDE``,
``QUANTITY`` and ``PRICE``. A cancel needs ``CLORDID``. Every report needs ``CLORDID``, and a fill
needs ``QUANTITY``. A message of a matched template is rejected with ``FIELD`` (a report is counted
in ``REPORTS_INVALID`` and not applied) when a required field is absent, or, for a new order or a
replace, when the account or instrument is out of range, the side equals none of the three codes,
the quantity is 0 or above 2^32 - 1, or the scaled price saturated. A fill with quantity 0 or above
2^32 - 1 is invalid in the same way.

Truncation and length
~~~~~~~~~~~~~~~~~~~~~

A message is rejected with ``TRUNCATED`` when a present field of its matched template ends past
its last byte or past byte 63 (``OFFSET + WIDTH + 1 > min(byte count, 64)``). Software must keep
every field within the first 64 bytes. It is rejected with ``LENGTH`` when its byte count is below
``MIN_LENGTH`` or above ``MAX_LENGTH`` of the template, or when a present ``LENGTH`` field differs
from the byte count.

Checks
------

A message has exactly one reason code, the lowest-numbered code among the checks that fail, or
``NONE`` when it is released. Checks that need a matched template pass for an unmatched message.
A cancel is checked only for ``FRAMING``, ``TRUNCATED``, ``LENGTH``, ``TEMPLATE``, ``SESSION``,
``PARITY``, ``FIELD`` (a missing ``CLORDID``) and ``UNKNOWN_ORDER``. It is exempt from kills,
throttles, the ratio window and every price, size and exposure check. A cancel-replace is checked
like a new order with its new quantity and price, plus the book checks.

.. list-table:: Reason codes in priority order
   :header-rows: 1
   :widths: 6 22 72

   * - Code
     - Name
     - Fails when
   * - 0
     - ``NONE``
     - released
   * - 1
     - ``FRAMING``
     - a framing fault of the ingress
   * - 2
     - ``TRUNCATED``
     - a present field ends past the message or past byte 63
   * - 3
     - ``LENGTH``
     - byte count outside the template's limits, or a ``LENGTH`` field that differs
   * - 4
     - ``TEMPLATE``
     - no template matches
   * - 5
     - ``SESSION``
     - the session's ``ENABLE`` is clear
   * - 6
     - ``KILLED``
     - a new order or replace whose session kill or the global kill is set, or whose account kill
       is set with ``ACCOUNT`` present and in range
   * - 7
     - ``PARITY``
     - a parity error in a table entry the message uses
   * - 8
     - ``FIELD``
     - a required field is missing or out of range
   * - 9
     - ``ACCOUNT``
     - the account config entry's ``ENABLE`` is clear
   * - 10
     - ``INSTRUMENT``
     - the instrument config entry's ``ENABLE`` is clear
   * - 11
     - ``RESTRICTED``
     - the instrument's ``RESTRICTED`` is set
   * - 12
     - ``MAX_QUANTITY``
     - quantity > ``MAX_QUANTITY`` of the instrument
   * - 13
     - ``MAX_NOTIONAL``
     - quantity x abs(price), saturated to 2^63 - 1, > ``MAX_NOTIONAL`` of the account
   * - 14
     - ``COLLAR``
     - the reference price is not valid, or abs(price - ref) x 10,000 > ``COLLAR_BPS`` x abs(ref)
   * - 15
     - ``SHORT_LOCATE``
     - side is short sell and ``LOCATE`` is absent or zero
   * - 16
     - ``DUPLICATE``
     - a new order whose (session, client order ID) is held by the book
   * - 17
     - ``UNKNOWN_ORDER``
     - a cancel or replace whose (session, client order ID) is not live in the book
   * - 18
     - ``REPLACE_PENDING``
     - a replace for an order that already has a replace pending
   * - 19
     - ``REPLACE_MISMATCH``
     - a replace whose account, instrument or side differs from the live order's
   * - 20
     - ``BOOK_FULL``
     - a new order whose two index buckets are both full, or no free order slot
   * - 21
     - ``POSITION_FULL``
     - a new order for an (account, instrument) pair that is not in the position table and whose
       bucket holds eight pairs
   * - 22
     - ``SHORT_SELL``
     - a sell (not short sell) whose quantity increase exceeds net position - open sell quantity of
       the pair
   * - 23
     - ``EXPOSURE``
     - the reservation increase would take the account's open quantity or notional for the side
       above its limit
   * - 24
     - ``SESSION_THROTTLE``
     - the session's rate bucket does not conform
   * - 25
     - ``ACCOUNT_THROTTLE``
     - the account's rate bucket does not conform
   * - 26
     - ``RATIO``
     - the account's ratio window has no credit

The collar and notional arithmetic is exact integer arithmetic on the scaled values, with no
rounding. The collar products are at most 80 bits wide. A sell and a short sell count as the sell
side for exposure. Codes 16 to 26 belong to the state units (book, exposure and position,
throttles).

Parity
~~~~~~

Every table entry carries even parity over its data bits, computed on write and checked on every
read. An order-side message uses its session config entry. A message without a framing fault also
uses its matched template and, for a new order or replace, the account config entry when ``ACCOUNT``
is present and in range, the instrument config entry and the instrument's reference-price entry when
``INSTRUMENT`` is present and in range, and the state entries it reads, as follows. A matched new
order, cancel or replace with ``CLORDID`` present reads every way of both of its book-index buckets
and, when its key is found, that order's order-store entry. A new order or replace whose account and
instrument are present and in range also reads every way of its pair's position bucket and its
account's exposure entry. A matched new order or replace also reads its session's throttle entry
and, when ``ACCOUNT`` is present and in range, its account's throttle entry. A parity error in any
entry it uses rejects it with ``PARITY`` unless a lower code applies. Because the data of an entry
is kept as written and only its parity is wrong, the other checks still see the stored data.

Every parity event is counted in ``PARITY_COUNT``. A parity event is one order-side message or
report with at least one bad entry in use, or one host read of a bad entry. The first event after
``PARITY_LOG`` was cleared is logged with its table and index (for a message or report, the bad
entry with the lowest table number and, within that table, the lowest index) and sets
``IRQ_STATUS.PARITY``. An event that meets the write that clears the log is logged after the clear,
so the clear never drops an event that software could not have read.

A valid report reads both book-index buckets of its key and, when the key is found, the order's
order-store entry. When the report then applies to that order (it is not counted in
``REPORTS_UNKNOWN``), it also uses the order's exposure entry and every way of its pair's position
bucket, and a fill with ``RATIO_EN`` also uses the account config entry (in the bank active at the
report's first beat) and the account throttle entry of the order's account. A report with a
parity error in one of these entries is not applied and is counted in ``REPORTS_INVALID`` and in
``REPORTS_BY_KIND`` (it extracted without a fault), never in ``REPORTS_UNKNOWN``. A bad book-index
way or order-store entry sets the global kill, because the order's account cannot be trusted, and a
bad exposure, position, account config or account throttle entry sets the kill of the order's
account. The kill takes effect as if written through ``KILL_CONTROL`` 2 cycles after the report's
commit. Like an order-side message, a report uses its session config entry and, without a
framing fault, its matched template (both in the bank active at its first beat). A parity error in
either is a parity event and makes the report invalid (see Reports), so it reads no state and
raises no kill.

The scope lists are not read by messages or reports. A parity error found while they are updated or
read by the mass-cancel walker is a parity event of its own, logged as table 13, and it marks the
lists untrusted until reset, so that every later mass-cancel pass uses the scan of the order store.
The free list carries parity as well. A bad free-list entry is dropped, so its slot is lost until
reset, and is a parity event logged as table 14 with index 0. While the free list refills after
dropped entries, a new order can fail with ``BOOK_FULL`` although free slots remain. The walker
checks the parity of every order-store entry and every word of its record of cancelled slots that it
reads. A bad order-store entry is a parity event logged as table 9 with the slot as index, and a bad
word of the record is one logged as table 15 with the word number (slot div 64) as index (see Kill
and mass cancel for what the pass does with them). List, free-list and walker events can only come
from a faulty RAM, and their cycle is not specified.

When several events arise in one cycle, all are counted and the one logged is chosen in this
order: an order-side message, a report, the scope lists or the walker, the free list, the build of
a generated cancel, a host read.

Reference prices
----------------

The reference-price port writes one entry per transfer (``VALID`` set, price as given). It is
ready in every cycle after the init sweep except the cycle in which an order reads the table
(c15 of each message whose window matched a new-order or replace template, whatever its later
framing result) and cycles in which a host table access uses the table. An update transferred in
cycle u is seen by an order with first beat in c0 exactly when u <= c0 + K_ref, with
**K_ref = 14**. A host write to the table takes effect in some cycle between the write of
``TABLE_CONTROL`` and the end of ``TABLE_BUSY``, so an order whose c0 + 14 falls in that interval
may see either value. A host write and a stream update of the same
entry take effect in the order of their cycles. An update for an instrument at or above
``NUM_INSTRUMENTS`` is accepted and discarded.

Verdict, notices and egress
---------------------------

A released message leaves on the egress as specified under Timing. A rejected message is dropped
whole and answered with one reject notice. Notices leave in message order.

.. list-table:: Reject notice (``m_notice``, three beats, ``tkeep`` all ones, ``tuser`` session)
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0
     - 7:0
     - reason code
   * - 0
     - 13:8
     - session
   * - 0
     - 19:16
     - template index (0 when unmatched)
   * - 0
     - 20
     - template matched
   * - 0
     - 23:21
     - kind of the matched template (0 when unmatched)
   * - 0
     - 31:24
     - byte count (0 for ``FRAMING``)
   * - 0
     - 63:32, 15:14
     - zero
   * - 1
     - 63:0
     - client order ID (0 when the field was not present or the template did not match)
   * - 2
     - 63:0
     - ``time_ns`` sampled at c0

An audit record (five beats, ``tkeep`` all ones, ``tlast`` on beat 4) is written for every
order-side message and for every generated cancel. The records of order-side messages are in
verdict order.

.. list-table:: Audit record
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0
     - 7:0
     - reason code (0 released)
   * - 0
     - 13:8
     - session
   * - 0
     - 19:16
     - template index
   * - 0
     - 20
     - template matched
   * - 0
     - 23:21
     - kind
   * - 0
     - 31:24
     - byte count
   * - 0
     - 33:32
     - record type (0 order verdict, 1 generated cancel)
   * - 0
     - 63:34, 15:14
     - zero
   * - 1
     - 63:0
     - client order ID
   * - 2
     - 31:0, 47:32, 63:48
     - quantity, instrument, account
   * - 3
     - 63:0
     - price in ticks
   * - 4
     - 63:0
     - ``time_ns`` at c0 (at the cancel's build for a generated cancel)

The record of a generated cancel has reason 0, the order's session, the cancel template's index,
matched set, the cancel template's ``KIND``, the cancel's byte count (the image ``LENGTH``, or 64
when that is 0 or above 64), the order's client order ID, open quantity, instrument, account and
price in ticks, and the ``time_ns`` of the cycle in which the cancel is built. The records of
generated cancels are in the order of the cancels on the egress. Their place among the records of
order-side messages depends on the cycle of the build and is not specified.

Fields that the message did not carry read as zero in the notice and the audit record, and a
field wider than its slot is cut to its low bits. For a ``FRAMING`` reject every field of the notice
and the audit record other than the reason, the session and the time is zero. For any other reject
they describe the matched template and the fields as extracted, with bytes past the end of the
message read as zero.

Reports
-------

The report stream follows the order ingress rules for ``tkeep``, ``tuser``, the 192-byte limit and
the six-cycle spacing of first beats, but reports may have gaps. ``s_report_tready`` stays high from
a report's first beat to its ``tlast``. Between reports it is high once the init sweep has finished
and at least 6 cycles have passed since the previous first beat, and it never waits for the egress
or for the notice and audit streams. A report's timeline starts from the cycle r_end in which its
``tlast`` is transferred. Reports are scheduled in arrival order at r_sched = max(r_end, r_sched of
the previous report + 6), so at most one report enters the extractor every six cycles.

A report uses the templates and the session config entry of its ``tuser`` in the bank that was
active in the cycle of its first beat, and is matched and extracted by the rules of Templates and
extraction. It extracts with a fault, and is invalid, when it has a framing fault (the faults of
Framing faults other than a gap), no matching template, a truncated field, a length fault (the
rules of Truncation and length), a parity error in its matched template or its session config
entry, or a field error (a missing ``CLORDID``, or a fill without a valid ``QUANTITY``, see
Required fields). The session config ``ENABLE`` does not apply to reports. An invalid report reads
no state and changes nothing.

Three counters follow a report. ``REPORTS_BY_KIND`` counts every report that extracts without a
fault, by kind. ``REPORTS_INVALID`` counts every report that extracts with a fault, and every
report that is not applied because a state entry it uses has a parity error (see Parity).
``REPORTS_UNKNOWN`` counts every report that extracts without a fault but finds no order to apply
to (see Open-order book).

State and commit order
----------------------

All state lives in tables that only a commit changes. Every operation that reads or writes state
has one commit cycle, and the serialization order is the order of commit cycles.

* An order-side message commits in c25, whatever its kind or verdict.
* Every report, valid or not, is ready in r_sched + **T_R** with **T_R = 24**. A host write to a
  state table (account exposure, position, account throttle or session throttle) whose
  ``TABLE_CONTROL`` write is accepted in cycle w
  is ready in w + **T_H** with **T_H = 4**. Reports and host state writes are served in order of
  their ready cycles, a report first on a tie. Each commits in the first cycle at or after its
  ready cycle that is at least 2 cycles from every order commit and at least 2 cycles after the
  previous served commit. The delay from ready to commit is at most 8 cycles.
* A host read of a state table returns the entry as left by every commit before the
  ``TABLE_CONTROL`` write, and may or may not include commits made while ``TABLE_BUSY`` is set.

An operation sees the state left by every commit before its own, including those of the orders
just before it. The state changes of a rejected order-side message, an invalid report and a report
with a parity error are discarded.

Reports are expected to answer messages that have left the egress. A report is applied as specified
under Open-order book when the new order that inserted its key committed at least 32 cycles before
the report, and, for a fill, when no replace ack of its order committed less than 32 cycles after
the replace that it acknowledged. Otherwise the gate either applies the report as specified or
counts it in ``REPORTS_UNKNOWN`` without effect. No exchange can produce these cases, because an
order-side message starts to leave the egress 7 cycles after its commit at the earliest, and a
report that answers it commits at least T_R cycles after its ``tlast``, which comes after that
departure. A fill for an order whose replace has committed but is not yet acknowledged is an
ordinary case and is applied as specified.

Open-order book
~~~~~~~~~~~~~~~

The book holds up to ``NUM_ORDERS`` orders keyed by (session, client order ID). Each order lives in
one order-store slot. The index is two-choice. Each half has ``NUM_BOOK_BUCKETS`` buckets of eight
ways, and a way holds a key and its slot. The key is the 70-bit value {session, client order ID}
with the session in the upper bits. Bucket bit *r* of the left half is the parity of (key AND
``BOOK_LEFT_ROWS[r]``), and likewise for the right half with ``BOOK_RIGHT_ROWS``. A table of
``2^n`` buckets uses rows 0 to n - 1. The row constants are listed in the appendix.

A new order is inserted into the half whose bucket holds fewer keys (the left half on a tie), in
the lowest-numbered empty way of that bucket. Its slot is taken from the free list, a queue of free
slots that holds 0, 1, 2 up to ``NUM_ORDERS`` - 1 in that order after reset. A slot freed by a
commit joins the tail of the queue, so slots are reused in the order in which they were freed. A new
order fails with ``BOOK_FULL`` when both of its buckets hold eight keys or the free list is empty.

At default sizes an empty book takes 65,536 new orders with random keys, with no delete between
them, without a ``BOOK_FULL`` reject, except with a probability below 3 x 10^-5 per fill. The figure
assumes that the two bucket numbers of a key are uniform and independent, which the hash gives for
random keys. It is the 95% bound of a simulation of the insertion rule alone over 100,000 fills
(``make book-full-rate``), in which the fullest bucket held seven keys in 2.6% of the fills and six
in the rest.

An order is live from its insert until it ends. It ends when a fill leaves no open quantity, or on a
cancel confirm or an order reject. An order that ends without a pending replace is deleted, which
empties its index way and returns its slot to the free list. An order that ends with a replace
pending keeps its key and slot, marked ended with zero reservation, until a replace ack or replace
reject for it commits, which then deletes it. A new order with that key fails with ``DUPLICATE``
until then, and every other report for the ended key is counted in ``REPORTS_UNKNOWN``. This keeps a
late replace reject from matching a new order that reuses the ID.

A live order reserves rq = max(open quantity, pending quantity) and rn = max(open notional, pending
notional) while a replace is pending, and its open values otherwise. An ended order reserves
nothing. Notional is quantity x abs(price), saturated to 2^63 - 1.

.. list-table:: Effects of released orders and applied reports
   :header-rows: 1
   :widths: 18 42 40

   * - Event
     - Book
     - Exposure and position
   * - new order released
     - insert with open quantity, price and open notional from the message
     - reserve, live count + 1, allocate the pair if new
   * - replace released
     - set pending quantity, price and notional from the message
     - reserve the increase of rq and rn at once
   * - cancel released
     - none
     - none
   * - fill of f, with o the open quantity
     - if f >= o the order ends, otherwise open quantity o - f and open notional minus
       f x abs(price), saturated
     - reservation to its new value, net position + min(f, o) for a buy and - min(f, o) for a
       sell or short sell, live count - 1 if the order ends
   * - replace ack
     - with a replace pending: open quantity, price and notional take the pending values and the
       pending replace is cleared. Without one: none. For an ended order: delete
     - reservation to its new value
   * - replace reject
     - with a replace pending: the pending replace is cleared. Without one: none. For an ended
       order: delete
     - reservation to its new value
   * - cancel confirm or order reject
     - the order ends
     - reservation to zero, live count - 1
   * - new ack, cancel reject
     - none
     - none

A report applies to the order held by the book for its (session, client order ID), where the
session is the report's ``tuser``. A report that finds no such order, or finds an ended order and
is not a replace ack or replace reject, is counted in ``REPORTS_UNKNOWN`` and changes nothing. A
fill's notional uses the order's price at the fill's commit, which is the pending price when a
replace ack committed before it.

The book keeps two doubly linked lists of live orders, one per session and one per account, for
the mass-cancel walker. A new order is linked at the head of its session list and of its account
list when it is inserted, and an order is unlinked from both when it ends, in the same commit. A
list therefore runs from the newest live order to the oldest.

Exposure and position
~~~~~~~~~~~~~~~~~~~~~

The account exposure holds, per account and side, the open quantity (48 bits) and the open
notional (64 bits). A buy counts on the buy side, and a sell and a short sell count on the sell
side. The position table has ``NUM_POSITION_BUCKETS`` buckets of eight ways keyed by {account,
instrument} (28 bits, account upper), hashed with ``POSITION_ROWS``. An entry holds the pair, its
net position (signed 64 bits), its open sell quantity (48 bits) and its live count (16 bits).

The exposure of an account side is the sum of the reservations of its live orders, and the open
sell quantity of a pair is the sum of rq over the pair's live sell and short-sell orders. Every
event changes them by (new reservation - old reservation), wrapping at their width, so the sums hold
by construction. The live count is the number of live orders of the pair.

A new order for a pair that is not in the table allocates the lowest-numbered empty way of the
pair's bucket, with zero net position. It fails with ``POSITION_FULL`` when all eight ways hold
other pairs. An entry is freed in a commit that ends one of its orders and leaves its live count and
its net position both at zero, and a freed way reads as zero. The live count is kept modulo 2^16, so
it reads as zero while all 65,536 orders of a full book are on one pair. A report whose pair is not
in the table changes the book and the exposure and leaves the position table unchanged.

Let the increase be the new reservation minus the old one, for quantity and for notional, of the
order-side message (for a new order the quantity and notional of the message, for a replace max(0,
new quantity - open quantity) and max(0, new notional - open notional)). A new order or replace
fails with ``EXPOSURE`` when, for quantity or for notional, its increase is above zero and the
side's open value plus the increase is above the side's ``OPEN_QUANTITY_LIMIT`` or
``OPEN_NOTIONAL_LIMIT``. The sum is compared exactly, without wrapping. A limit of zero therefore
allows no open orders on that side. A sell (not a short sell) fails with ``SHORT_SELL`` when its
quantity increase is above zero and above the pair's net position minus its open sell quantity,
compared as signed numbers, with a pair that is not in the table counting as zero.

Throttles
~~~~~~~~~

Each session and each account has a GCRA bucket, kept as its theoretical arrival time (TAT). A
new order or replace is checked against the bucket of its session, with ``GCRA_INTERVAL`` I and
``GCRA_TOLERANCE`` L of its session config entry, and against the bucket of its account (when
``ACCOUNT`` is present and in range) with the two values of its account config entry, both in the
bank it sampled at c0. With now the ``time_ns`` sampled at c0, the message conforms to a bucket when
TAT <= now + L, and a released message sets TAT = max(TAT, now) + I. The sums are unsigned 64-bit
values and wrap. A bucket whose interval is zero always conforms and is left unchanged. A message
that does not conform fails with ``SESSION_THROTTLE`` or ``ACCOUNT_THROTTLE``.

The ratio window (``RATIO_EN``) applies to new orders and replaces of an account whose
``RATIO_ENABLE`` is set. The account throttle entry holds a window number, a credit count and a
``RATIO_VALID`` bit, all zero after reset. A message's window is w = now >> ``WINDOW_SHIFT``. The
credits in effect are ``BASE_ALLOWANCE`` when ``RATIO_VALID`` is clear or w differs from the
stored window (a new window), and the stored credits otherwise. The message fails with ``RATIO``
when the credits in effect are zero. A released message stores its window w, the credits in effect
minus one and sets ``RATIO_VALID``. A window that differs counts as new in either direction, so a
change of ``WINDOW_SHIFT`` starts a new window at the next message.

A fill report that applies to its order (see Open-order book) adds credits to the account of the
order when ``RATIO_EN`` is set and the account's ``RATIO_ENABLE`` is set in the bank active at the
report's first beat. With w = t >> ``WINDOW_SHIFT``, where t is the ``time_ns`` sampled at the
report's first beat, the new credits are ``BASE_ALLOWANCE`` + ``FILL_RATIO`` when ``RATIO_VALID`` is
clear or w is above the stored window, and the stored credits + ``FILL_RATIO`` otherwise, saturating
at 2^32 - 1. The fill stores the larger of w and the stored window and sets ``RATIO_VALID``, so a
fill timed in an earlier window than the last message adds its credits to the current window.

Throttle state changes only for a released new order or replace and for an applied fill. The state
of a message that is rejected for any reason, including a throttle of another bucket, is left
unchanged. Cancels neither use nor change throttle state. With ``RATIO_EN`` = 0 the ratio check
always passes and the window, credit and ``RATIO_VALID`` fields of table 10 read as zero.

A parity error in a throttle entry is repaired by a host write of the entry (tables 10 and 11).
Until then the session or account rejects new orders and replaces with ``PARITY`` and drops its
fills, as the parity rules say.

Kill and mass cancel
--------------------

A kill sets or clears the global kill, a session's kill or an account's kill through
``KILL_CONTROL``. A kill written in cycle w applies to every message whose first beat is in
c0 >= w + 4 and to none before. A killed scope rejects new orders and replaces with ``KILLED``. It
does not stop cancels or reports. A ``KILL_CONTROL`` write for a session or account beyond the
table, or with scope 3, has no effect. ``KILL_STATUS``, ``SESSION_KILL_LO``, ``SESSION_KILL_HI`` and
``ACCOUNT_KILL_STATE`` show the kill state that a message with its first beat in the cycle of the
read would use, so a write shows from w + 4. ``IRQ_STATUS.KILL`` is set when a write or a report
changes a kill bit. After a write accepted in w that changes a kill bit of any scope,
``IRQ_STATUS.KILL`` reads 1 from w + 5, and ``irq`` is high from then when the bit is enabled. For
a kill raised by a report that changes a bit, both hold from the report's commit cycle + 7. When a
write and a kill raised by a report take effect in the same cycle, the write is applied first and
the raise last. Each is a change of its own, so a clear and a raise of the same set bit in one
cycle leave the bit set and still set ``IRQ_STATUS.KILL``.

A kill write with ``MASS_CANCEL`` set also asks for a mass-cancel pass over its scope, which
generates a cancel for the killed live orders of the scope (see below). The kill bits take effect by
the rule above, without waiting for the pass, and the request for the pass waits until the messages
that the kill does not cover have gone. Every ``KILL_CONTROL`` write that takes effect and sets a
kill or has ``MASS_CANCEL`` set, and every kill raised by a report, takes a place in a request queue
of 32 places, in the order of their cycles. A write and a raise of the same cycle share one place. A
request of cycle w is due in cycle r when r >= w + 36 and every order-side message with c0 <= w + 3
was drained before r. The queue releases its oldest request in the first cycle in which that request
is due and releases at most one request per cycle, so a request is released in cycle max(r, p + 1),
where r is the first cycle in which it is due and p is the release cycle of the request ahead of it.
The release never depends on later writes, and it comes at most 31 cycles after the request is due.

The drain follows the messages in order. Message m is drained in cycle
d(m) = max(e(m), d(m - 1)) + 1, where d(m - 1) is the drain cycle of the message before it and e(m)
is the cycle in which the last beat of a released message leaves the egress, or the cycle in which a
rejected message is dropped. A rejected message without a framing fault is dropped when its last
beat leaves the hold line, which is 32 cycles after it arrived. A message with a framing fault is
dropped in the first cycle in which none of its beats leaves the hold line. The framer passes no
beat after the fault to the hold line, so a message that goes on after its fault is dropped 32
cycles after the fault beat, before the rest of it has arrived.

A request of cycle w finds the 32 places taken when 32 earlier requests of the queue are released
after cycle w + 3, and it then joins the overflow set instead. The overflow set is released as a
whole in the first cycle in which its newest request is due, so while the queue is full every
further request delays the release of the overflow requests before it. A released overflow set is
empty again, and the next request that finds the queue full starts a new one. With one write every
second cycle and no raises, a request joins the overflow set only when the request written 64
cycles before it is released 68 or more cycles after its write.

Passes run one at a time in the mass-cancel walker. Each scope has one pending-pass bit, which a
released request with ``MASS_CANCEL`` sets. A pass ends in the cycle before ``IRQ_STATUS.PASS_DONE``
is set. The walker is free from reset and from the cycle after a pass ends. In every cycle s in
which the walker is free and has not yet chosen a pass, it chooses the first scope, in the order
global, sessions by number, accounts by number, whose pending bit was set by a release in cycle s -
2 or earlier. A global or session pass is taken in cycle s + 1 and an account pass in cycle s + 3. A
pass taken in cycle t serves every request of its scope released in cycle t or earlier and clears
the scope's pending bit. A request of that scope released after t sets the bit again, so the scope
gets a second pass only for a request released after its first pass was taken. Requests of one scope
released before the pass is taken never cause a second pass.

A pass follows the scope's list of live orders (a global pass follows every session list in turn).
For every order whose session, account or the global kill is set at its visit, it builds a cancel.
When the order under the walker's cursor leaves its lists (it ends, with or without a pending
replace), the cursor moves to that order's successor in the list being walked, in the same commit,
so the walker never follows the links of an order that has left its lists. On a parity error in a
list link or head, the event is logged and the pass is completed by a scan of every order-store slot
for live orders in scope.

The walker counts a kill at a visit in cycle u only when the kill applies to a message with c0 = u
and the write or raise that set it after it was last clear was released, by the queue or with the
overflow set, before u. A write that sets a kill already set does not change when the kill counts,
and a clear counts at once. An order that a kill covers at a visit therefore started no later than
cycle w + 3 of that write and has left the egress, so a cancel never leaves ahead of the order it
cancels.

A cancel consists of the bytes of the cancel image of the order's session ``LAYOUT`` up to its
``LENGTH``, with every present field of the image's cancel template overwritten by the order's value
(``CLORDID``, ``ACCOUNT``, ``INSTRUMENT``, ``SIDE`` as the template's side code, ``QUANTITY`` as the
open quantity, ``PRICE`` as the price in ticks and ``LENGTH`` as the cancel's byte count). A
``LENGTH`` of 0 or above 64 in the image gives a cancel of 64 bytes. Each field takes the low
``WIDTH`` + 1 bytes of its value in the order that its ``BE`` gives, where two written fields
overlap the higher-numbered descriptor wins, and bytes at or past the byte count are not sent. A
present ``LOCATE`` field is not written and keeps the image bytes. Cancel k of a pass (k from 0) is
due at the pass start + 8k, where the pass start is the cycle in which the pass builds its first
cancel. A due cancel takes the next message boundary on the egress ahead of released messages, and
overdue cancels leave back to back, so the pass emits one cancel every 8 cycles while in-scope
orders remain. Exposure is released only by the exchange's cancel confirm.

A cancel is built only when its audit record can be written beyond the records that the audit FIFO
keeps for the order-side messages in the pipeline, so a stalled audit stream holds the pass and
never costs a verdict record. A cancel is built in cycle b only when the audit FIFO, counting a
record whose last beat was transferred in b - 1 as still held, can take one record for every message
inside the pipeline in b, one for every cancel built earlier whose record is not yet written, and
three more, which are its own record and the records of a message whose first beat is not yet inside
the pipeline and of the next message. Flow control keeps a new message from taking the room of those
records or of the four more it keeps while generated cancels flow, and a waiting cancel record holds
new messages back, so the cancels of a pass keep their rate and released messages share the egress
and the audit stream with them. With 48-byte orders back to back on the other sessions, cancels of 3
beats leave 5 egress beats in 8 to released messages, and the five-beat audit records of the cancels
leave 3 audit beats in 8 to the orders, so the ingress slows to about one message in 13 cycles while
the pass runs. A cancel image of 57 bytes or more takes every message boundary, and released
messages then wait until the pass ends.

A scan after a list parity error visits the live orders of the pass's scope in slot order (every
live order for a global pass), with the same rule for building a cancel, except for the orders
that the record of cancelled slots (below) shows as cancelled by the pass. An order can be visited
by more than one pass, for example by a global pass and then by a pass of its account before the
exchange has confirmed the first cancel, and each visit that finds its kill set builds a cancel. The
exchange answers the later ones with cancel rejects. The cancel image, the cancel template and the
session's ``LAYOUT`` are read in the bank active when the cancel is built. A build that reads one
or more of them with a parity error is one parity event, logged with the bad entry of the lowest
table number, and the cancel is still built from the stored data. Note that the ``PRICE`` field is
not scaled back to wire units and never carries the price of a pending replace, so it is the wire
price only when the cancel template's ``PRICE_SCALE`` is 1.

A pass never builds a cancel from an order-store entry with bad parity. That order is skipped, the
error is a parity event (see Parity), and the pass goes on with the next order of its list or scan.
The record of cancelled slots holds one bit per order-store slot, in words of 64 slots (one word
when ``NUM_ORDERS`` is below 64), and is cleared at every pass start. A list walk records every
order it cancels, and a scan after a list parity error in the same pass skips the recorded orders,
so a pass never cancels an order twice. A word is read only while it holds a cancel of the pass. The
walk reads a word to record a cancel in a word that already holds one, and the scan reads every word
that holds one. A word without a cancel of the pass counts as empty and is not read, so its parity
is not checked. A word read with bad parity counts every slot in it as already cancelled, and the
error is a parity event (see Parity). The scan then skips every order of that word, and those that
the pass had not cancelled are left for a later pass. The walk itself never reads the record to
decide a visit. A pass that starts as a scan, because the lists were already untrusted, visits every
slot once and reads no record.

``KILL_STATUS`` shows a pass running (pass active) and at least one scope waiting for its pass (pass
pending). Pass pending reads set from w + 4 at the latest after a write with ``MASS_CANCEL``, until
the pass of that scope is taken. A pass ends when it has visited its last order, and a few of its
cancels can then still wait for the egress. A pass over a scope without live orders ends without a
cancel. ``IRQ_STATUS.PASS_DONE`` is set when a pass ends, and ``CANCELS_GENERATED`` counts every
cancel when it is built. With ``AUDIT_EN`` every generated cancel has an audit record. With
``MASS_CANCEL_EN`` = 0 the ``MASS_CANCEL`` bit of ``KILL_CONTROL`` is ignored and the kills alone
take effect, there is no request queue, the pass bits and ``CANCELS_GENERATED`` read as zero, and
``PASS_DONE`` never sets.

Control
-------

The templates, session config, cancel images, instrument config and account config (tables 0 to 5)
are banked: each has two banks, the active bank, which messages, reports and generated cancels
read, and the shadow bank, which host writes go to. A write of ``COMMIT`` in cycle w flips the
active bank for every message whose first beat is in c0 >= w + 4, and for no message before. A
report uses the bank active in the cycle of its first beat, and a generated cancel the bank active
when it is built. ``STATUS.ACTIVE_BANK`` shows the bank that a message starting in the cycle of the
read would use, so it changes in w + 4. Software brings the new shadow bank up to date itself.

Shadow hold
~~~~~~~~~~~

After a ``COMMIT`` written in cycle w, host writes to banked tables wait until the old bank is no
longer read (``STATUS.SHADOW_HOLD``). The hold lasts until every order-side message that sampled the
old bank has read its tables, which takes 24 cycles, and until every report whose first beat came
before w + 4 (and which so uses the old bank) has reached its ready cycle r_sched + T_R. By then the
report has read its template, its session entry and, with ``RATIO_EN``, its account config entry. A
read of ``STATUS`` in cycle r shows ``SHADOW_HOLD`` set when, for a ``COMMIT`` in some cycle w,
r >= w + 1 and either r <= w + 24 or r <= r_sched + T_R - 1 of a report whose first beat came
before w + 4.

The report part of the hold has no time limit. Reports may have gaps of any length, so a report
that started before w + 4 and is still in progress keeps the hold until its ``tlast`` arrives and
it reaches its ready cycle, and a report that stops in mid-message keeps it until reset. Such a
report is neither cut short nor dropped. It is applied, or counted as invalid, with the entries of
the bank that was active at its first beat, so it never sees a mix of old and new entries.

A banked write that meets the hold is accepted with ``OKAY`` and waits with ``STATUS.TABLE_BUSY``
set, with the entry and index that it took at its ``TABLE_CONTROL`` write (see Table access).
Nothing else waits for the hold:

* Register reads and writes, ``KILL_CONTROL`` writes and ``COUNTER_CLEAR`` take effect as at any
  other time.
* Reads of any table, including either bank of a banked table, and writes to the tables without
  banks (reference prices and the state tables) complete in their usual time. A state-table write
  still commits at w + T_H.
* A further ``COMMIT`` flips the bank at its own w + 4. It starts a new hold by the same rules, so
  the hold then lasts until the later of the two ends. A report in progress at that ``COMMIT`` keeps
  the bank of its first beat. A banked write that is busy at that ``COMMIT`` follows the rule
  below.

Every banked write, held or not, is released in one cycle h: the first cycle after its
``TABLE_CONTROL`` write in which a read of ``STATUS`` would show ``SHADOW_HOLD`` clear (the cycle
right after the write when no hold is running). In cycle h the write takes the bank that is the
shadow bank in h, and it takes the parity injection when ``PARITY_INJECT`` has ``ARM`` set for its
table in h. No write accepted in h or later changes either choice, and ``TABLE_BUSY`` clears within
64 cycles of h. Therefore:

* An ``ARM`` for its table that ``PARITY_INJECT`` holds in h applies to the write, also when it was
  written while the write was held, and ``ARM`` then clears. An ``ARM`` written in h or later does
  not apply to it and stays for the next stored write to its table, and a ``PARITY_INJECT`` write
  accepted in h itself is kept as written, whatever the held write took.
* A ``COMMIT`` written after the ``TABLE_CONTROL`` write and before h, while the write is held,
  starts a new hold, and the write waits for that hold as well. It then lands in the shadow bank
  after that ``COMMIT``'s flip, the bank that this ``COMMIT`` does not make active.
* A ``COMMIT`` written in h or later neither holds the write again nor moves it. The write is in the
  bank that this ``COMMIT`` makes active, and it has landed before any message, report or generated
  cancel that uses that bank reads the entry, even when ``TABLE_BUSY`` is still set at the flip.

Either way the write lands whole in one bank. The end of the hold depends on the reports in
progress, so software cannot always tell in which of the two cases a ``COMMIT`` falls. A read of
``STATUS`` after the ``TABLE_CONTROL`` write that shows ``SHADOW_HOLD`` clear shows that h is at or
before the cycle of the read, so a ``COMMIT`` written after that read makes the write active.
Software that must know the bank of a banked write waits for ``TABLE_BUSY`` to clear before it
writes ``COMMIT``.

Only one table access runs at a time, so while a banked write waits every other table command
answers ``SLVERR`` and has no effect (see Table access). Software that may need table access during
a long hold checks that ``SHADOW_HOLD`` is clear before it starts a banked write.

Reset and init
~~~~~~~~~~~~~~

The block has one clock and one reset, so a reset always covers the whole block. In every cycle in
which ``rst_n`` is low, every ready and valid output is low and ``irq`` is low, so no transfer
completes on any port during reset. Reset clears the control state, registers, counters, kill state
and the flop tables (templates invalid, sessions disabled), then an init sweep writes every SRAM
entry to zero data with valid parity (configs disabled, reference prices invalid, state tables
empty, every order slot in the free list). The sweep takes at most 2 x max(``NUM_INSTRUMENTS``,
``NUM_ACCOUNTS``, ``NUM_ORDERS``, ``NUM_BOOK_BUCKETS``, ``NUM_POSITION_BUCKETS``) + 64 cycles. Until
it ends (``STATUS.INIT_DONE``) the stream ports are not ready and table commands answer ``SLVERR``,
while register reads and writes work from the first cycle after reset.

Host interface
--------------

The AXI4-Lite slave accepts a write when both ``awvalid`` and ``wvalid`` are high and no write
response is waiting (``bvalid`` low), raising ``awready`` and ``wready`` together for one cycle.
That cycle is the write cycle w. ``bvalid`` follows in the next cycle and holds until ``bready``. A
read is accepted when ``arvalid`` is high and no read response is waiting (``rvalid`` low), and
``rvalid`` follows in the next cycle. A write or read is therefore not accepted in the cycle in
which the response before it is taken. Address bits 1 and 0 are ignored. A write and a read can be
accepted in the same cycle. A read returns the state of the cycle in which it is accepted, and a
write takes effect at the end of its cycle w, so a read accepted in w returns the value from before
the write, even for the same register. A read of an unmapped address returns 0 with ``SLVERR``. A
write to an unmapped or read-only address, a write with ``wstrb`` other than ``4'hF``, a table
command while a table access is busy, with an unknown table or an index out of range, or before the
init sweep ends, has no effect and answers ``SLVERR``. ``awprot`` and ``arprot`` are ignored.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Content
   * - 0x000
     - ``ID``
     - RO
     - ``0x50544731``
   * - 0x004
     - ``VERSION``
     - RO
     - ``0x00010000``
   * - 0x008
     - ``FEATURES``
     - RO
     - [0] ``MASS_CANCEL_EN``, [1] ``AUDIT_EN``, [2] ``RATIO_EN``, [12:8] log2 accounts, [20:16]
       log2 instruments, [28:24] log2 orders
   * - 0x010
     - ``CONTROL``
     - WO
     - [0] ``COUNTER_CLEAR``, writing 1 clears ``PARITY_COUNT`` and every counter at 0x100 to
       0x1FF, reads 0
   * - 0x014
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``, [1] ``ACTIVE_BANK``, [2] ``TABLE_BUSY``, [3] ``SHADOW_HOLD``, [4]
       ``TABLE_PARITY`` (the last table read had a parity error)
   * - 0x018
     - ``COMMIT``
     - WO
     - writing [0] = 1 flips the active bank, reads 0
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - [0] ``PARITY``, [1] ``KILL``, [2] ``PASS_DONE``
   * - 0x024
     - ``IRQ_MASK``
     - RW
     - enables for ``IRQ_STATUS``, reset 0
   * - 0x030
     - ``PARITY_COUNT``
     - RO
     - parity events
   * - 0x034
     - ``PARITY_LOG``
     - RW
     - [31] ``VALID``, [28:24] table, [19:0] index. Any write clears it.
   * - 0x038
     - ``PARITY_INJECT``
     - RW
     - [4:0] table, [8] ``ARM``. The next host write to that table that is stored (not answered
       with ``SLVERR``) stores inverted parity, then ``ARM`` clears. For a held banked write see
       Shadow hold.
   * - 0x040
     - ``TABLE_CONTROL``
     - WO
     - [0] ``WRITE``, [1] ``ACTIVE`` (read the active bank), [12:8] table. A write starts the
       access at ``TABLE_INDEX``.
   * - 0x044
     - ``TABLE_INDEX``
     - RW
     - [19:0] entry index
   * - 0x080 to 0x0CC
     - ``DATA0`` to ``DATA19``
     - RW
     - staging window, written before a table write, read after a table read
   * - 0x100 + 4r
     - ``VERDICT_COUNT[r]``
     - RO
     - r = 0 released messages, r = 1 to 26 rejects with reason r
   * - 0x180
     - ``CANCELS_GENERATED``
     - RO
     - cancels built by mass-cancel passes
   * - 0x184
     - ``REPORTS_INVALID``
     - RO
     - invalid reports
   * - 0x188
     - ``REPORTS_UNKNOWN``
     - RO
     - reports for no live order
   * - 0x1A0 + 4k
     - ``REPORTS_BY_KIND[k]``
     - RO
     - valid reports of kind k, k = 0 to 6
   * - 0x200
     - ``KILL_CONTROL``
     - WO
     - [0] ``SET`` (clear when 0), [2:1] scope (0 global, 1 session, 2 account), [3]
       ``MASS_CANCEL``, [31:16] session or account
   * - 0x204
     - ``KILL_STATUS``
     - RO
     - [0] global kill, [1] pass active, [2] pass pending
   * - 0x208
     - ``SESSION_KILL_LO``
     - RO
     - kill bits of sessions 0 to 31
   * - 0x20C
     - ``SESSION_KILL_HI``
     - RO
     - kill bits of sessions 32 to 63
   * - 0x210
     - ``ACCOUNT_KILL_INDEX``
     - RW
     - [15:0] account
   * - 0x214
     - ``ACCOUNT_KILL_STATE``
     - RO
     - [0] kill bit of that account, 0 for an account at or above ``NUM_ACCOUNTS``

Reset clears every register other than ``ID``, ``VERSION`` and ``FEATURES`` to zero, including
the staging window. Counters are 32 bits and wrap. Reserved bits read as zero and writes to them
are ignored. A write-only register reads as zero with ``OKAY``. Offsets 0x100 to 0x1FF that are
not listed read as zero with ``OKAY``, and a write to them answers ``SLVERR``.

A ``COUNTER_CLEAR`` written in cycle w clears the counts, and reads from w + 2 show the cleared
counts. A message whose verdict is in w or later is counted after the clear, and one whose verdict
is before w only before it. Reports, parity events and generated cancels are counted some cycles
after their commit, event or build, a delay that is not specified, so one close to w may be counted
on either side of the clear.

Table access
~~~~~~~~~~~~

A table access copies one entry between the staging window and a table. ``STATUS.TABLE_BUSY`` is
set from the cycle after the accepted ``TABLE_CONTROL`` write until the access completes, which is
within 64 cycles for every table, plus the rest of a ``SHADOW_HOLD`` for a banked write. A read of a
banked table reads the shadow bank unless ``ACTIVE`` is set, and ``ACTIVE`` is ignored for writes
and for tables without banks. Which bank a banked write lands in, and which parity injection it
takes, when a ``COMMIT`` or a ``PARITY_INJECT`` write comes while it is busy, is given under Shadow
hold. A read of an entry with a parity error still returns its data and sets
``STATUS.TABLE_PARITY``. An access takes its index from ``TABLE_INDEX``, and a write its entry
from the staging window, in the cycle of its ``TABLE_CONTROL`` write, so later writes of
``TABLE_INDEX`` and ``DATA`` do not change the access. A read replaces the
whole staging window when it completes, so ``DATA`` writes while a read is busy are lost. Staging
bits beyond an entry's width are written as zero by a read and ignored by a write.

.. list-table:: Tables
   :header-rows: 1

   * - Id
     - Table
     - Entries
     - Banked
     - Host
   * - 0
     - order templates
     - 16
     - yes
     - RW
   * - 1
     - report templates
     - 16
     - yes
     - RW
   * - 2
     - session config
     - 64
     - yes
     - RW
   * - 3
     - cancel images
     - 4 (one per layout)
     - yes
     - RW
   * - 4
     - instrument config
     - ``NUM_INSTRUMENTS``
     - yes
     - RW
   * - 5
     - account config
     - ``NUM_ACCOUNTS``
     - yes
     - RW
   * - 6
     - reference prices
     - ``NUM_INSTRUMENTS``
     - no
     - RW
   * - 7
     - account exposure
     - ``NUM_ACCOUNTS``
     - no
     - RW, commits at w + T_H
   * - 8
     - position (index bucket x 8 + way)
     - 8 x ``NUM_POSITION_BUCKETS``
     - no
     - RW, commits at w + T_H
   * - 9
     - order store
     - ``NUM_ORDERS``
     - no
     - RO
   * - 10
     - account throttle
     - ``NUM_ACCOUNTS``
     - no
     - RW, commits at w + T_H
   * - 11
     - session throttle
     - 64
     - no
     - RW, commits at w + T_H
   * - 12
     - book index (half x ``NUM_BOOK_BUCKETS`` x 8 + bucket x 8 + way)
     - 16 x ``NUM_BOOK_BUCKETS``
     - no
     - RO
   * - 13
     - scope lists (slot links, then 64 session heads, then account heads)
     - ``NUM_ORDERS`` + 64 + ``NUM_ACCOUNTS``
     - no
     - RO

A write to a read-only table answers ``SLVERR``. Table numbers 14 (free list) and 15 (the walker's
record of cancelled slots) appear only in ``PARITY_LOG``, and a table command with either answers
``SLVERR``. A host write to the account exposure, the position table or a throttle table replaces
the whole entry and is a commit of its own (see State and commit order). Software that writes them
takes over keeping them consistent with the book.

Entry layouts
~~~~~~~~~~~~~

Bit *n* of the staging window is bit n mod 32 of ``DATA``\ (n div 32).

.. list-table:: Template entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - DATA0
     - 0
     - ``VALID``
   * - DATA0
     - 3:1
     - ``KIND``
   * - DATA0
     - 5:4
     - ``LAYOUT``
   * - DATA0
     - 11:6
     - ``TYPE_OFFSET``
   * - DATA0
     - 13:12
     - ``TYPE_WIDTH`` (bytes minus 1)
   * - DATA0
     - 14
     - ``TYPE_BE``
   * - DATA0
     - 23:16
     - ``MIN_LENGTH``
   * - DATA0
     - 31:24
     - ``MAX_LENGTH``
   * - DATA1
     - 31:0
     - ``TYPE_VALUE``
   * - DATA2
     - 31:0
     - ``PRICE_SCALE``
   * - DATA3
     - 7:0, 15:8, 23:16
     - ``SIDE_BUY``, ``SIDE_SELL``, ``SIDE_SHORT``
   * - DATA4 + f div 2
     - 16 (f mod 2) + 10 to 16 (f mod 2)
     - descriptor f: [0] ``PRESENT``, [6:1] ``OFFSET``, [9:7] ``WIDTH``, [10] ``BE``

.. list-table:: Session config, cancel image, instrument config and reference price entries
   :header-rows: 1

   * - Table
     - Word
     - Field
   * - session config
     - DATA0
     - [0] ``ENABLE``, [2:1] ``LAYOUT``
   * - session config
     - DATA1, DATA2
     - ``GCRA_INTERVAL``, ``GCRA_TOLERANCE`` (ns)
   * - cancel image
     - DATA0 to DATA15
     - image bytes 0 to 63, byte k in DATA(k div 4) bits 8 (k mod 4) + 7 to 8 (k mod 4)
   * - cancel image
     - DATA16
     - [7:0] ``LENGTH`` (1 to 64), [11:8] cancel template (order template index)
   * - instrument config
     - DATA0
     - [0] ``ENABLE``, [1] ``RESTRICTED``, [31:16] ``COLLAR_BPS``
   * - instrument config
     - DATA1
     - ``MAX_QUANTITY``
   * - reference price
     - DATA0
     - [0] ``VALID``
   * - reference price
     - DATA1, DATA2
     - price, low word first

.. list-table:: Account config entry
   :header-rows: 1

   * - Word
     - Field
   * - DATA0
     - [0] ``ENABLE``, [1] ``RATIO_ENABLE``, [13:8] ``WINDOW_SHIFT``
   * - DATA1, DATA2
     - ``MAX_NOTIONAL``
   * - DATA3, DATA4
     - ``OPEN_QUANTITY_LIMIT`` buy, sell
   * - DATA5, DATA6
     - ``OPEN_NOTIONAL_LIMIT`` buy
   * - DATA7, DATA8
     - ``OPEN_NOTIONAL_LIMIT`` sell
   * - DATA9, DATA10
     - ``GCRA_INTERVAL``, ``GCRA_TOLERANCE`` (ns)
   * - DATA11
     - [15:0] ``BASE_ALLOWANCE``, [31:16] ``FILL_RATIO``

.. list-table:: State entries
   :header-rows: 1

   * - Table
     - Word
     - Field
   * - account exposure
     - DATA0, DATA1[15:0]
     - open quantity buy (48 bits)
   * - account exposure
     - DATA2, DATA3[15:0]
     - open quantity sell (48 bits)
   * - account exposure
     - DATA4, DATA5
     - open notional buy
   * - account exposure
     - DATA6, DATA7
     - open notional sell
   * - position
     - DATA0
     - [0] ``VALID``, [31:16] account
   * - position
     - DATA1
     - [15:0] instrument, [31:16] live count
   * - position
     - DATA2, DATA3
     - net position (signed)
   * - position
     - DATA4, DATA5[15:0]
     - open sell quantity (48 bits)

.. list-table:: Order store, book index and scope-list entries
   :header-rows: 1

   * - Table
     - Word
     - Field
   * - order store
     - DATA0
     - [0] ``LIVE``, [1] ``ENDED``, [3:2] side (0 buy, 1 sell, 2 short sell), [4]
       ``PENDING``, [13:8] session, [31:16] account
   * - order store
     - DATA1
     - [15:0] instrument
   * - order store
     - DATA2, DATA3
     - client order ID
   * - order store
     - DATA4
     - open quantity
   * - order store
     - DATA5, DATA6
     - price in ticks (signed)
   * - order store
     - DATA7, DATA8
     - open notional
   * - order store
     - DATA9
     - pending quantity
   * - order store
     - DATA10, DATA11
     - pending price (signed)
   * - order store
     - DATA12, DATA13
     - pending notional
   * - book index
     - DATA0
     - [0] ``VALID``, [13:8] session, [31:16] slot
   * - book index
     - DATA1, DATA2
     - client order ID
   * - scope lists, slot
     - DATA0, DATA1
     - next and previous slot in the session list, each [15:0] slot and [16] ``VALID``
   * - scope lists, slot
     - DATA2, DATA3
     - next and previous slot in the account list, same format
   * - scope lists, head
     - DATA0
     - first slot of the list, [15:0] slot and [16] ``VALID``

.. list-table:: Throttle entries
   :header-rows: 1

   * - Table
     - Word
     - Field
   * - account throttle
     - DATA0, DATA1
     - GCRA TAT (ns)
   * - account throttle
     - DATA2, DATA3
     - ratio window number
   * - account throttle
     - DATA4
     - ratio credits
   * - account throttle
     - DATA5
     - [0] ``RATIO_VALID``
   * - session throttle
     - DATA0, DATA1
     - GCRA TAT (ns)

With ``RATIO_EN`` = 0 a write of the account throttle table ignores the ratio fields.

A deleted order's order-store entry has ``LIVE`` and ``ENDED`` clear, and the rest of it is left as
it was. A report that ends an order changes only ``LIVE`` and ``ENDED`` of its entry, so a fill
that ends it leaves the open quantity and notional, and an order that ends with a replace pending
keeps ``PENDING`` and the pending fields. A replace ack or reject that clears a pending replace
clears ``PENDING`` and leaves the pending fields as they were. An empty index way has ``VALID``
clear and the rest of it is left as it was. The links of a slot that is in no list are left as they
were and carry no meaning. After reset every entry of these tables reads as zero.

Interrupts
~~~~~~~~~~

``IRQ_STATUS.PARITY`` is set when a parity event is logged (the first event after ``PARITY_LOG``
was cleared), ``KILL`` by any change of kill state, and ``PASS_DONE`` when a mass-cancel pass ends.
A bit stays set until software writes 1 to it. When the write that clears a bit meets an event that
sets it, the bit stays set. ``irq`` is high while any bit set in ``IRQ_STATUS`` is enabled in
``IRQ_MASK``.

Appendix: hash rows
-------------------

The rows are 70-bit (book) and 28-bit (position) constants, written here in hexadecimal, row 0
first. They are produced by the project's hash generator and also appear in the hash package of
the RTL.

.. include:: hash_rows.inc
   :literal:
   :start-line: 2
