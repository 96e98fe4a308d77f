Formal Proofs
=============

Five units are proved with SymbiYosys, the FIFO and the free list at small sizes and the hold
line, sequencer and egress at the sizes of the block, which they take from the package. Each
harness drives its unit through the unit's ports and interfaces only, so the proofs survive
internal changes, and is placed with its sby file in ``dv/formal/<unit>``. A harness resets the unit in the first cycle and never again.
Where the full history would be too large, a property follows one item (a cycle, a beat or a
queue entry) that a free input chooses, so the proof holds for every choice. The same properties
are written as concurrent assertions in the bound checkers and run in every simulation that
contains the unit.

``make formal`` runs all proofs, in parallel under ``make -j``, and prints one line per proof
with its result, its kind and its run time, then the list again with a summary. It fails when a
proof fails, is undecided, times out (30 minutes per proof) or writes no result. A proof named
``unit.task`` is task ``task`` of ``dv/formal/unit/unit.sby``.

Proofs
------

An unbounded proof holds in every cycle. It is either a k-induction, whose depth is the number of
cycles in the induction step, or an IC3 proof (abc pdr). A bounded proof (abc bmc3) holds in the
first cycles after reset, up to its depth, and says nothing about later cycles.

.. list-table::
   :header-rows: 1
   :widths: 16 48 12 8 16

   * - Proof
     - Property
     - Kind
     - Depth
     - Sizes
   * - ``hold_line``
     - A cycle chosen at the input reappears at the output exactly 31 cycles later, with or
       without a beat, and a beat keeps every field. With the input register ahead of the hold
       line, a beat taken in c0 leaves in c32.
     - k-induction
     - 36
     - package sizes
   * - ``fifo.depth1`` to ``fifo.depth8``
     - The count and the empty and full flags follow the handshake (a push when full and a pop
       when empty are ignored), and a chosen entry leaves after exactly the entries pushed before
       it, with its data.
     - pdr
     - none
     - ``WIDTH`` 8, ``DEPTH`` 1, 2, 4 and 8
   * - ``free_list``
     - A valid head after init shows a slot that is in range and not live, so no slot is handed
       out twice or is both free and live. The head is empty only when every slot is live, so
       no slot is lost. The init sweep ends within 2 ``NUM_ORDERS`` cycles and no parity event
       is raised.
     - bounded
     - 40
     - ``NUM_ORDERS`` 8
   * - ``sequencer``
     - Commits are at least 2 cycles apart and order commits fall 24 cycles after their start.
       Every other commit serves the oldest ready operation (a report first on a tie, a host
       write with its table), never before its ready cycle, and no operation waits more than 8
       cycles from its ready cycle to its commit. At most 4 operations are due in the queue at
       once, counting those that enter it two cycles ahead of their ready cycle.
     - pdr
     - none
     - queue depth 4
   * - ``egress.control``
     - A cancel leaves only between order messages and whole, ends on its own last beat, and is
       taken only when presented. Every order beat that leaves was released and has not left yet,
       so no beat of a rejected message leaves, and the credit is high exactly when no released
       beat waits.
     - bounded
     - 40
     - fifo depth 64
   * - ``egress.order``
     - A chosen released beat leaves once, after every released beat held before it and ahead
       of every one held after it, with its last flag. A beat that is presented and not taken
       stays presented, with the same last flag and mark.
     - bounded
     - 18
     - fifo depth 64

The free list and egress are bounded because the contents of their storage (the SRAM ring and the
64-entry fifo) outlive any induction depth, and pdr did not close in the time tried, which each
sby file states. The egress order checks read the fifo data path, which makes them far slower to
solve than the others, so they run as a separate task at a smaller depth. First beats can reach
the egress from cycle 6, so ``egress.order`` covers 12 cycles of traffic and ``egress.control``
34. The free list finishes its init sweep in cycle 18 and then has 22 cycles of traffic.

On the shared 8-core build machine, with other jobs running, ``make formal`` with one job took
3 minutes 54 seconds, and all nine proofs passed. The longest proofs were the sequencer (71 s), the
free list (48 s), ``egress.control`` (34 s) and ``fifo.depth8`` (32 s).

Environments
------------

Inputs not listed below are free in each cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Environment
   * - ``hold_line``
     - All beat fields are free.
   * - ``fifo``
     - Push, pop and data are free, including a push when full and a pop when empty.
   * - ``free_list``
     - One init sweep starts in the cycle after reset. A slot is taken only from a valid head
       and returned only while live, never both in one cycle, and at most one of them in any two
       cycles, as one commit of the book does. Nothing is taken or returned before
       ``init_done``. The SRAM is the behavioral flop view of ``ptg_ram_sp`` with latency 3.
   * - ``sequencer``
     - Order starts are at least 6 cycles apart, and so are report framing results. One host
       table access is open at a time and is held until its ack. A state write is acknowledged
       3 cycles after its commit, as the state units do once the write is applied, and the next
       request rises no earlier than 3 cycles after an ack, as the table access unit allows.
       The verdict and the unit results are free.
   * - ``egress``
     - First beats arrive 32 cycles after the ingress took them, only where the credit was high
       and at least 6 cycles apart, with the credit high before reset. The verdict arrives 5
       cycles ahead of the first beat, the beats of a message follow back to back up to 24, and
       a message ends before the next first beat. A rejected message may stop without its last
       beat. A cancel has up to 8 beats, each held until taken, and its due flag stays high from
       its rise until the cancel has left. ``m_tready`` is free.

Checker assertions
------------------

The bound checkers state the same properties for simulation.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Checker
     - Assertions
   * - hold line
     - ``valid_delayed``, ``valid_has_source``, ``fields_delayed``
   * - FIFO
     - ``count_follows_handshake``, ``flags_match_count``, ``pop_in_push_order``
   * - free list
     - ``head_slot_in_range``, ``slot_taken_once``, ``slot_returned_live``, ``slot_never_lost``
       (every slot is live or lost to a parity error when the head is empty)
   * - sequencer
     - ``commits_apart``, ``order_commit_on_time``, ``ready_within_queue``, ``serve_only_ready``,
       ``serve_oldest``, ``oldest_within_wait``
   * - egress
     - ``sent_in_hold_order`` (every field of every released beat, in order),
       ``credit_while_none_waits``, ``cancel_between_messages``, ``cancel_not_split``,
       ``payload_stable_until_taken``

Limits
------

The following are not proved.

* That a released beat, a free slot or a ready operation eventually leaves. The proofs are safety
  properties only, and a unit that stops forever fails none of them. The bounded wait of the
  sequencer is the exception.
* Anything after the bound of a bounded proof, and any size other than those listed. The free list
  is proved at ``NUM_ORDERS`` 8, the smallest size it allows.
* A reset after the first cycle, a second init sweep of the free list, and SRAM parity errors,
  which the behavioral view never produces.
* The drain strobes of the egress and the report events, parity selection and kill raise of the
  sequencer.
