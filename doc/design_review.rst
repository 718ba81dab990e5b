Design review
=============

The plan of the gate was reviewed before any RTL was written, and again later by a second reading of the plan
against the requirements. Each finding below was worked through as a concrete case, and the plan was changed as
shown. The last column names the test or run that covers the finding, or says that it has none yet. A test listed
in the known-issues list (``doc/known_issues.rst``) is named there with its failure.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Forwarding only from P6 missed the index (read at P0) and the order records (read at P3). A cancel six slots
       after its new order found no entry, and two fills six slots apart lost one.
     - High
     - Forwarding spans every table's own read stage to P11: eleven operations for the index, eight for records.
     - ``wot_cancel_distance``, ``wot_duplicate_distance``, ``top_review``
   * - R2
     - Two different keys in one wash set, index bucket or position set both took the same free way, because
       forwarding compared keys only. The second insert overwrote the first.
     - High
     - In-flight inserts carry set, way and key. Later operations on the same set mask claimed ways, and the full
       check counts in-flight claims.
     - ``wot_bucket_pair``, ``exp_set_share``, ``wsh_set_full``, ``wsh_random``, ``top_full``,
       ``top_wash_set_full``
   * - R3
     - The wash compare at P9 missed the operation one slot ahead, so a buy was rejected against a sell whose cancel
       ack had just been applied. Free-slot counts had the same gap.
     - High
     - Cross and free-slot vectors are corrected at P10 for the operation at P11.
     - ``wsh_close`` drives a close and a mark clear one cycle ahead of an order through the unit's event inputs,
       and ``top_wash_r3`` puts a cancel ack one slot ahead of the crossing order at the top level.
   * - R4
     - A fill in the slot after a replace of the same order left the replacement with 100 leaves where the exchange
       had 60, so 440 stayed reserved for ever.
     - High
     - Replace acks carry both tokens and the exchange's leaves for the replacement and are applied as two
       operations. Every execution report carries leaves.
     - ``top_evt_fill_replace`` (fills before and after the replace, of the original and of the replacement, the
       specification's example, exposure and positions read back), ``wotevt_fill_replace``
   * - R5
     - After cancel-resting freed a slot that a new order then took, the resting order's cancel ack cleared the new
       owner's slot.
     - High
     - Each slot stores its owner's handle and session, and a close frees only a slot that still holds its handle.
     - ``wsh_close`` repeats closes of handles whose slots were taken again, and ``top_wash_r5`` does the same
       through cancel acks at the top level.

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Under a standing event backlog, a starving control operation (a kill, a lowered limit, a lock clear) lost
       every free slot to a queued event and never took effect.
     - High
     - A control operation that has waited 256 cycles takes the next slot ahead of events and orders.
       Single-stage table operations share a slot with an event that does not use those tables.
     - ``top_limit_inflight``, and ``vdt_frame`` for the 256-cycle bound
   * - L2
     - A scrub read passed a write parked in the write buffer and then wrote the stale word back over it, losing a
       reservation.
     - High
     - Scrub reads merge with the write buffer, a scrub write-back is dropped if the address was written after the
       scrub read, and a double-bit word is never written back.
     - ``tbl_scrub_race`` on the table's scrub port, ``mem_rec_scrub`` for the record tables, ``top_scrub_traffic``
       with every table walking under traffic
   * - L3
     - An account moved to another group while it had a working sell at 100 sent a buy at 101. The buy was matched
       only against the new group and crossed the account's own order.
     - High
     - The exposure record keeps the working-order count and the group those orders were accepted under. New orders
       and replaces are rejected (group move pending) until the count is zero.
     - ``exp_group_move``, ``exp_ev_group_move``, ``top_reasons``, ``top_evt_group_move`` (through fills and
       cancel acks to the first order under the new group)
   * - L4
     - Cancel-resting removed the resting slot at once. The exchange rejected the gate's cancel, the resting order
       stayed live, and a later buy crossed it unseen.
     - High
     - The slot stays, marked cancel-pending, and a later crossing order is rejected. A cancel reject clears the
       mark.
     - ``wsh_pending``, ``top_wash_pending`` for the marks and the pending reject. ``top_wash_l4`` clears
       the mark by a cancel reject with the gate flag.
   * - L5
     - A double-bit error in a word of lock bits, followed by any lock write to that word, rewrote it with fresh
       check bits and unlocked an account that software had not cleared.
     - High
     - A double-bit error in a lock word reads as all locked, and the word is rewritten all locked.
     - ``map_directed``, ``top_ecc``
   * - L6
     - A packet without tlast on beat 2 swallows what follows up to its tlast.
     - Not a fault
     - Every packet, from one tlast to the next, gets exactly one verdict.
     - ``ing_sanitizer``, ``top_sanitizer``, ``top_random``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With random keys a single 4-way hash rejects about 20% of 64K positions and 3.8% of 32K orders.
     - High
     - Two-choice hashing over two sub-tables for the index (2 x 8K x 4) and positions (2 x 16K x 4).
     - ``exp_place_full`` places 65,536 random positions and ``top_place_orders`` 32,768 orders with random
       IDs, accounts and symbols at full size, none refused. ``top_full`` fills buckets and sets at reduced sizes.
   * - B2
     - Index ways that shared a macro word made every removal a read-modify-write, so closing events needed an index
       read that collided with order reads.
     - High
     - Each index way sits in macros of its own and the record keeps its way, so a removal is a plain write.
     - ``top_evt_recycle`` (thousands of closes and reuses of 64 handles), ``wot_random``, ``wotevt_recycle``
   * - B3
     - A 16-entry write buffer less the 14 writes still in flight after a stall left two usable entries, and two
       streams in one bank stalled ingress at the target rate.
     - Medium
     - 32 entries. A read that hits the buffer skips its bank so the bank drains, and the watermark reserves only
       the writes that can still arrive.
     - ``tbl_two_keys``, ``tbl_aligned``, and no ingress stall in ``top_long``, ``top_throughput`` and ``top_long_hot``
   * - B4
     - An 8K execution-ID filter evicts an ID within about 1,200 fills, so a late repeated fill would be applied
       twice.
     - High
     - Records keep the last execution ID and every execution report carries leaves, so a repeated or stale report
       on a working order always fails. The filter adds repeats across orders within its window.
     - ``top_evt_lifecycle`` (repeats caught by the record and by the filter, in the next cycle),
       ``xid_consecutive``, ``xid_evict``, ``wotevt_duplicates``
   * - B5
     - At the target load orders and events fill every slot, so a control operation either stalls ingress or grows
       the event backlog.
     - Medium
     - Control operations on single-stage tables share a slot with an event that does not use those tables.
     - ``top_limit_inflight``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Under the cancel-resting policy a buy at 101 was forwarded while the group's sell at 100 was only marked
       cancel-pending. The buy can reach the exchange first and trade with the sell, and the gate cancel may be
       rejected or travel on another session.
     - High
     - Under this policy too the crossing order is rejected (reason wash retry) while the gate cancels are sent.
       A resubmission passes once the resting orders are closed.
     - ``top_wash_policy`` for the retry reject and its cancels. ``top_wash_s1`` closes the resting order
       by its cancel ack and resubmits.
   * - S2
     - A notional of 2^64 (price 2^34 equal to the reference, quantity 2^30) wrapped to zero in a 64-bit compare,
       reserved nothing and passed every limit.
     - High
     - The full 96-bit product is kept, and an order whose notional is 2^63 or more is rejected (notional range).
       Limit compares carry a guard bit, and fill notionals saturate.
     - ``arith_corners``, ``top_reasons``, ``top_review``
   * - S3
     - A gate cancel queued by an order launched two cycles after the resting order could leave on egress before
       the resting order itself. The exchange rejected the cancel and the resting order stayed live.
     - High
     - A generated cancel becomes eligible only at the c24 point of the order that caused it, and verdicts go
       first, so every target has already left.
     - ``top_wash_s3``, ``vdt_cancel``
   * - S4
     - A replace launched one slot after a fill of 40 on a 100-lot order reserved 100 x 11 at its multiply, which
       starts before the fill is decided, while the serial result is 60 x 11.
     - High
     - A replacement's leaves are its full new quantity until the replace ack sets the exchange's leaves, so its
       reservation depends only on the descriptor. The ack releases the difference.
     - ``top_review`` checks the reservation at the replace, and ``top_evt_fill_replace`` the fill that meets it
       with exposure read back exact.
   * - S5
     - 4,096 groups each placing one order in 8 symbols need 32,768 wash entries, but the store had 8,192.
     - High
     - The wash store has 2 x 4,096 sets x 8 ways, sized for 32K distinct pairs with hashing slack.
     - ``top_wash_s5`` places 32,768 working orders on 32,768 distinct group and symbol pairs at full size,
       ``wsh_full_size`` the same in the unit

Event reconciler
----------------

The cases E1 to E3 were found while the event reconciler was designed, by working them through the stage plan.
They were later reviewed from outside that design (see `Outside review of the event reconciler`_), which found the
cases E4 to E6.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - An execution report takes its account at P4 and the price for its multiply at P6. A NEW launched four cycles
       before it takes the report's handle at P11, when the report is at P7, so the report would be applied with the
       keys and price of the handle's previous order.
     - High
     - A take of the report's handle seen from P4 on, with the final record of the report's generation, raises
       ``EV_UNKNOWN``. Such a report names a token before the gate has sent it, and the specification makes that
       case free (Requests that meet, row 25).
     - ``wot_event_distance`` (reports right behind the new order they name), and the reference model fails any
       top-level test whose stimulus produces the case
   * - E2
     - A REPLACE_REJECT as one operation had to read the replacement's record, then the original's through the
       link, and write both, which the one read port of the order table cannot serve.
     - High
     - The reject names both tokens and launches as two operations, the second of which restores the original only
       when the first was applied.
     - ``top_evt_lifecycle``, ``wotevt_replace``
   * - E3
     - Events read their record at launch and orders four cycles later, so an event launched four cycles after a
       cancel met that cancel's read on the one port.
     - High
     - ``sur_evt`` does not launch an event in that cycle. With orders every other cycle it is the order's own
       cycle, so no event slot is lost at the target rate.
     - ``evt_order_read``, the read-port assertion of ``sur_wot``, ``top_evt_random``
   * - E4
     - A close removes the index way that its record names without looking at it. After an INDEX clear has emptied
       that way (double-bit error), a new order of another key can take it, and the old order's close then erases
       the new order's entry. Stimulus: order A (session 1, ID 0x1000) in sub-table 0, set 0, way 0, a double-bit
       error in that word, an INDEX clear of the bucket, order B (session 1, ID 0x1011, same bucket) accepted into
       way 0, then a CANCEL_ACK of A. Expected: a cancel of B is forwarded and a new order with B's ID fails
       ``DUPLICATE_ID``, since closing A removes only A's own entry (Working orders, Effects of an accepted
       order). Seen: the cancel fails ``UNKNOWN_ORDER`` and the new order is accepted.
     - Medium
     - Fixed. An INDEX clear no longer frees a bad way. It writes the way as taken, with a key that hashes to
       another set so that no request matches it, and the way stays taken until the order whose record names it
       closes, or until reset.
     - ``wotevt_close_way``
   * - E5
     - The second REPLACE_REJECT operation restores the original by handle and link alone. Once the first operation
       has closed the replacement, its handle is free, and the original's handle may hold a newer order. Stimulus,
       at a reduced ``ORDERS`` with every other handle in use: original O replaced by R, a fill closes O, a new
       order N takes O's handle, the REPLACE_REJECT of R arrives, and a replace of N launches between its two
       operations and takes R's handle. Expected: N stays ``REPLACE_SENT`` with its link to R, so a cancel of N
       fails ``ORDER_CLOSING``. Seen: N is set to ``WORKING`` and its pending mark cleared, and the cancel is
       forwarded. The later replace ack of N would fail ``EV_STATE`` and leave N's reservation for ever. The
       specification's own rule gives the same result, so the RTL and both models agree with it.
     - Low
     - Fixed. The second operation restores only when the original's record still has the generation of token 2,
       in the specification and in the RTL.
     - ``wotevt_restore_generation``
   * - E6
     - Launch rule 3 of the specification lets ACCOUNT, LIMIT, GROUP and SYMBOL commands share a cycle only with
       an event other than REF_PRICE. ``sur_evt`` also lets a REF_PRICE share with an ACCOUNT, LIMIT or GROUP
       command and keeps only SYMBOL commands apart, as the design's budget case B5 describes. The tables are
       disjoint and the stamp counts the command first, so no result differs.
     - Low
     - Fixed in the specification's wording: an event shares its cycle with a command on a table it does not
       use.
     - ``evt_random`` and ``evt_pairs`` check sharing against the RTL's rule

Short sales
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC1
     - A resting short sale crossed by a buy of its group under CANCEL_OLD. The gate cancel was built from the
       wash slot, which held no side code, so it would go out with side 2 for an order the exchange knows as side
       3. A client cancel with side 2 would match the record's sell bit and go out too.
     - High
     - The order record, the wash slot and the gate-cancel entry carry a short bit, and every egress beat of a
       short sale gives side 3. A cancel or replace must give its target's side code exactly, else
       ``ORDER_MISMATCH``.
     - ``top_locate_wash``
   * - LC2
     - Locate 150 and a short sale S1 of 100 working. A fill of 100 closes S1, and S2 of 100 launches in the next
       slot. If S2 meets the open short after the fill (0) but the locate before it (150), it passes where the
       serial result is ``LOCATE`` (0 + 100 > 50). A ``LOCATE`` command of -100 one slot ahead of S2 has the same
       hazard.
     - High
     - The locate and the open short are fields of the position word, changed by a fill and by the command in
       one write and forwarded as one word, so a later order sees both after the same operation.
     - ``top_locate_slots``
   * - LC3
     - A short sale that fails both ``LOCATE`` and ``WASH_RETRY``. With the new codes at 0x33 and 0x34 and the
       lowest code winning, ``WASH_RETRY`` would be reported, so the slots would be marked and gate cancels sent
       for an order that could never be forwarded.
     - Medium
     - ``LOCATE`` and ``LONG_SALE`` rank directly after ``POSITION``. An order rejected with either marks no slot
       and sends no cancel.
     - ``top_locate_wash``
   * - LC4
     - An overfill of a short sale, or a fill after software lowered the locate below the open short. A locate
       floored at zero would forget the deficit, so a later grant of 50 would fund 50 shares that the account had
       already sold short.
     - High
     - The locate is signed and a fill lowers it by its whole quantity with no floor. ``LOCATE`` adds a delta,
       and the sum saturates at -2^47 and 2^47-1 only.
     - ``top_locate_cmd``
   * - LC5
     - ``LOCATE`` on a pair that is not found while one candidate set reads with a double-bit error. Creating the
       entry in the other set would leave a second entry of the pair in the damaged set once a POSITION write
       restored it, and rebuilding the damaged set from a delta would lose the rest of the record.
     - Medium
     - The command ends with ``DOUBLE`` and writes nothing. It never rebuilds a word, and restoring a damaged set
       stays the POSITION write's job.
     - ``top_locate_cmd``

Outside review of the event reconciler
--------------------------------------

The review checked each case of the table above and each change the reconciler made to the plan, asking whether
the specification's rule gives serial results, whether the RTL does what the rule says, and whether a named test
covers it. It looked hardest at operations launched within 12 cycles of an event on the same handle, key, account
or symbol.

What was read
~~~~~~~~~~~~~

Read in full: ``rtl/sur_evt.v``, ``rtl/sur_wot.v``, ``rtl/sur_wot_event.v``, ``rtl/sur_wot_evcheck.v``,
``rtl/sur_wot_xid.v``, ``rtl/sur_wot_snoop.v``, ``rtl/sur_exp_acc.v``, ``rtl/sur_exp_pos.v`` and
``rtl/include/sur_report_close.vh``. In the interface specification, the sections Events (with Event checks,
Order lifecycle and Alarms), Requests that meet, Launch, timing and serial execution (with State stamp), Effects
of an accepted order, Words an operation uses, Effect of an error and Recovery. In the design, the sections Event
reconciler, Slot pipeline and Forwarding, with Working-order table.

Read in part: ``rtl/sur_wot_commit.v`` (the P10 and P11 part, where an event closes, removes its index entry and
gives its handle), ``rtl/sur_exp.v`` (the P0 to P5 event keys and flags), ``rtl/sur_arith.v`` (only the REF_PRICE
write of the reference word), the unit benches of ``sur_wot`` (event model, ``event_distance`` and
``index_clear``), of the event path (launch and commit rules) and of ``sur_evt`` (the ORDER-read rule), and the
top-level model's close.

Not read: ``sur_wsh``, ``sur_map``, ``sur_vdt``, ``sur_thr``, ``sur_wot_store``, ``sur_wot_index``,
``sur_wot_alloc`` and ``sur_wot_free``. The wash, lock and verdict sides of an event (WASH_LOC, the lock of an
account after a double-bit error, the commit rule) were therefore not reviewed, nor was the claim of the allocator
that a handle given back at P11 is the one an insert at P10 takes.

Findings per item
~~~~~~~~~~~~~~~~~

E1. The rule is sound. A take of the handle seen at P4 or later comes from an order launched one to seven cycles
before the report, whose c24 is at least 15 cycles after the report's launch, so the case lies inside row 25 of
Requests that meet. A take seen at P0 to P3 reaches the stage register of P4 through the snoop, so the keys at P4
and the price at P6 are then those of the new record, and no other write changes a record's keys or price. The
RTL sets the flag for stages 4 to 10 and adds an insert at P10 into the applied view, and the check uses the final
record's generation, so a take under another generation still gives ``EV_STALE`` as serial execution does. A
report that gives up this way also reads the exposure and positions of the old record's account and reports any
error in them, which serial execution would not, but it uses none of them. ``wot_event_distance`` covers
distances 1 to 10, and its model marks the same window.

E2. The split is sound while the replacement is live, and the RTL follows the specification, with the commit of
the first operation kept in a register and the two outcomes at P11 handled when the two operations are adjacent.
The rule for the second operation leaves out the generation, and that is unsafe once the first has freed the
replacement's handle (E5). ``wotevt_replace`` and ``top_evt_lifecycle`` cover the ordinary cases.

E3. The rule is sound and the RTL blocks every event, REF_PRICE and garbage included, in the cycle four cycles after
a cancel, a replace or an ORDER read. The record port has no other reader, since a retire does not read the record.
``evt_order_read`` checks the rule against the launch bus, the wot unit and top-level benches bind the read-port
assertion (the unit bench of the event path does not), and the event path bench keeps the same rule.

R4 (replace ack in two operations). The RTL matches the Expected leaves and Order lifecycle tables. The second
operation writes the replacement's reservation as its price times the new leaves, and ``sur_exp`` releases the
difference on the same account and position key. Adjacent operations on one account or key are taken through the
chained versions at P9, as for orders.

B2 (the record keeps its index way). This is the cause of E4. Everything else about the removal is forwarded: an
order one slot behind sees the freed key, way and handle, and a later insert sees the way through the snoop.

B4 (last execution ID in the record). The filter and the record check are forwarded at every distance, including
an insert at P10 that evicts the ID under check. A CANCEL_REJECT with the gate flag stores its ID only in the
filter, as specified, so a repeat of it that arrives after the filter has dropped the ID passes when the leaves have
not changed and clears the mark of a later gate cancel. That costs one more gate cancel, not a missed cross.

Events within 12 cycles. On one handle, the record and pending word are snooped from P0 to P10 and the operation at
P10 is applied in both outcomes of P11. On one account and position key, ``sur_exp_acc`` and ``sur_exp_pos`` merge
the writes of the three operations ahead at P8, the operation two ahead at P9 and the one ahead in the chained
version, which leaves no gap. On one execution ID, ``sur_wot_xid`` merges writes from P3 on and tries the insert at
P10. On one symbol, REF_PRICE writes the reference word at P0 on the same single-port macro as the orders' read, so
an order launched one cycle later already reads it. No missed forwarding was found on these paths.

Outside review of the wash, lock and verdict sides of an event
--------------------------------------------------------------

This review took up what the review of the event reconciler left out: how an event frees or unmarks a wash slot,
how a double-bit error found by an event locks its account, and how ``sur_vdt`` commits an event, raises its alarm
and sends gate cancels. Each case was worked through cycle by cycle where stages meet, asking whether the
specification's rule gives serial results, whether the RTL does what the rule says, and whether a named test
covers it. The files were read as they stand, before their split into smaller modules.

What was read
~~~~~~~~~~~~~

Read in full: ``rtl/sur_wsh_decide.v``, ``rtl/sur_wsh_view.v``, ``rtl/sur_wsh_match.v``, ``rtl/sur_vdt.v`` and
``rtl/sur_vdt_cancel.v``. In the interface specification, the sections Events (with Event checks, Order lifecycle
and Alarms), Wash matching, Words an operation uses, Effect of an error, Locks, Recovery, Flow control and Requests
that meet, with Launch, timing and serial execution (with State stamp). In the design, the sections Slot pipeline,
Locks, Decision loop, Output queues and credits, Wash matcher (with Wash store, Wash pipeline, Forwarding, Slot
rules and ECC reports) and Event reconciler.

Read in part: ``rtl/sur_wsh.v`` (all but its port and signal declarations), ``rtl/sur_map.v`` (the stage flags, the
account, limit and group reads and the whole lock path from the read at P6 to the write at P11 with its report, but
not the report queue), ``rtl/sur_evt.v`` (the arbiter and the stamp only), ``rtl/sur_wot_event.v`` and
``rtl/sur_wot_evcheck.v`` (where ``wot_close_p10``, ``wot_unmark_p10`` and ``wot_used_p10`` come from),
``rtl/include/sur_defs.vh`` (operation kinds and reason codes), the unit benches of ``sur_wsh`` (model of events and
clears), ``sur_map`` (event locks) and ``sur_vdt`` (notice fill), and the WASH write of the top-level model.

Not read: ``sur_wsh_tags``, ``sur_wsh_loc``, ``sur_wsh_pay`` and ``sur_wsh_ecc`` (the tables and the report
queue of the wash unit), ``sur_thr``, ``sur_exp`` (whose ``exp_dbe_p10`` was taken as its port table says) and
``sur_csr``.

Findings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E7
     - A WASH write on a set whose tag word reads with a double-bit error writes a zero tag into every way of the
       set but an empty payload word only into the named way. The other ways keep their old payload words, and
       events still reach them through WASH_LOC, as do WASH reads and the scrub. Stimulus: sell orders on two
       keys that land in two ways of one set of sub-table 0, a double-bit error in the sell half of the payload
       of the way not named, another in the tag word of a third way, a WASH write naming the first way, then a
       CANCEL_ACK of the order in the second way. Expected: the set is emptied (Recovery, table writes), so the
       close finds no slot, uses no word with an error and is applied. Seen: ``wsh_dbe_p10`` is set for the
       close and the payload word is reported double a second time. ``sur_vdt`` therefore does not apply the
       event and its ECC_DOUBLE stands as the alarm, and ``sur_map`` locks the account, while the exchange has
       closed the order and the gate keeps its reservation. The scrub also keeps reporting that word on every
       pass, and a WASH read of the way returns its old slot with the entry not valid. The unit model leaves the
       other payload words as the RTL does, and the top-level model empties the set as the specification says.
     - Low
     - Fixed in ``sur_wsh``. The clear writes the named way at P11 as before and the other seven ways follow,
       one a cycle, through the same payload write port and forwarding, in cycles without a payload write of an
       operation. ``wsh_stall`` holds the launch from the clear's P0 until the last way is written, so only
       orders that were already past ingress launch behind it, and they find the set through its zero tags. A
       way that such an order writes drops out of the sweep. The unit model now empties the set as well.
     - ``wsh_clear_all``

Findings per item
~~~~~~~~~~~~~~~~~

A close in the cycles around a crossing order. With the close one slot ahead of the order, the order computes
both reasons at P9 and picks one by ``vdt_commit_p11``, and the version with the close also drops the way that
the close frees when it empties the entry, so a creation at P10 sees that way. Two to six slots ahead, the close's
write reaches the order as the write of the cycle at P9 or P8, or from the three-entry history at P8. With
the close one or two slots behind the order, the event's view at P10 takes the order's write by place, so a close
written after a mark keeps the mark. A close that a double-bit error vetoes frees nothing, because the free at P11
is qualified by the commit. ``wsh_close``, ``wsh_overtaken``, ``wsh_random`` and ``top_wash_r3`` cover these
distances.

The cancel-pending mark and its clear. The slots to mark are the crossing slots of the P9 view that are valid and
not pending after the commit at P11, which is the same set the chosen reason counts, so the mask and the reason
agree whichever way the event ahead went. ``sur_vdt`` marks only a clean new order or replacement that no other
unit failed, and since the wash codes are the highest, its final reason is then the wash reason. An unmark clears
the pending bit of the handle's slot only, and writes nothing when the slot was not marked. A freed slot keeps its
pending bit with its valid bit clear, which no check reads. ``wsh_pending``, ``top_wash_pending``, ``top_wash_s1``
and ``top_wash_l4`` cover this.

WASH_LOC of a handle whose slot was taken again. A close frees only a valid slot whose token holds its handle, and
WASH_LOC is forwarded by handle from P0, a write in the read's own cycle included. An insert that takes the
handle while the event is in flight moves the event's place, and the event then finds the new slot through the
write history, as the record view of ``sur_wot`` moves to the new record. Only the early report of case E1 meets
this, and the specification leaves it free. The slot match ignores
the generation. That is safe because a live handle holds one slot and an applied close frees it. A slot that a
retire leaves behind (double-bit WASH_LOC word) belongs to a handle that is never handed out again.
``wsh_close``, ``wsh_retire``, ``top_wash_r5`` and ``top_close_reuse`` cover this.

A double-bit error found by an event, with orders in flight on its account. ``sur_vdt`` vetoes the event when
``wot_used_p10`` is set with ``exp_dbe_p10`` or ``wsh_dbe_p10``, and ``sur_map`` issues the lock write at P11
whether the event commits or not. An order one slot behind gets ``ACCOUNT_LOCKED`` from the prediction at P9, and
orders two to five slots behind take the written word at their stage. An order on the same account also reads
the bad exposure or position word, so it ends with ``ECC``, which is the lower code, as serial execution gives.
When the lock word itself reads double, the event writes all 64 bits, as an order would. The specification does
not say what an event writes there, but no account is unlocked by it. ``map_directed`` puts an order right
behind each kind of locking event, and ``top_evt_lifecycle`` runs the exposure case at the top level.

The commit rule and alarms. An event commits when it is not garbage, ``sur_wot`` did not fail it and no used word
is double. The alarm takes ``EV_GARBAGE``, then the record's own ``ECC_DOUBLE``, ``EV_UNKNOWN`` and ``EV_STALE``,
then a double in a used word, then the rest, which is the order of Event checks. An ``ECC_DOUBLE`` outcome sends
no beat, since the error report sends one. The second operation of a two-operation event carries token 2,
because ``sur_evt`` swaps the tokens on the launch bus.

An alarm or notice at a full notice queue. The two banks take a notice and an alarm of one cycle together, the
notice first, and a beat is dropped only when 64 are held, counting the notice of the same cycle. A dropped alarm
still pulses ``vdt_alarm_valid``. Two more beats wait outside the queue, in the register at its head and in the
output register, so with the reject stream held from empty the first drop comes at the 67th beat.
``vdt_notice_fill`` plans its fills that way, and ``vdt_notice_meet`` and ``top_reason_counts`` cover the rest.

Gate cancels while egress is stalled. Each marked order takes one entry of the slot queue at P11, and the credit
counts those entries with the orders not yet at P11 and the two that may be coming, so no entry is refused. A
cancel enters the egress register only when the egress queue is empty and no accepted verdict is at P21, and an
entry becomes eligible in the cycle after its P21 push, which is c24 of its order. Events and table commands do
not wait on egress. ``vdt_cancel`` and ``top_wash_deadlock`` cover this.

A reset in mid-operation. The stage flags, queue pointers, bank turns, drop count and lock write enables are reset
at once, data registers without reset are qualified by them, and the wash tables sweep to zero before anything
launches. ``wsh_reset``, ``top_reset`` and ``top_evt_reset`` cover this.

Outside review of the wash store tables and the throttles
---------------------------------------------------------

The two reviews above left out the tables of the wash store with its report path, and the throttle unit. This
review read them against the interface specification and the design, and worked the cases below, cycle by cycle
where stages meet. For each it asked whether the specification's rule gives serial results, whether the RTL does
what the rule says, and whether a named test covers it. Cycles are given from the launch of the first operation
of a case in cycle *t*, at full size.

What was read
~~~~~~~~~~~~~

Read in full: ``rtl/sur_wsh_tags.v``, ``rtl/sur_wsh_loc.v``, ``rtl/sur_wsh_pay.v``, ``rtl/sur_wsh_ecc.v``,
``rtl/sur_wsh.v``, ``rtl/sur_ecc_q.v``, ``rtl/sur_thr.v``, ``rtl/sur_thr_merge.v`` and ``rtl/sur_thr_check.v``.
In the interface specification, the sections Wash matching, Throttles and kill switches, ECC (with Words an
operation uses, Effect of an error, Locks, Recovery, Scrub and Reports), Flow control, Requests that meet, Checks
and reason codes, and the WASH and BUCKET rows of Table commands. In the design, the sections Wash matcher (with Wash
store, Wash pipeline, Forwarding, Slot rules and ECC reports) and Throttles (with Refill counter, Buckets and
fingerprints, Forwarding and ECC), and the command table of the table writes.

Read in part: ``rtl/sur_wsh_view.v`` (its logic, not its header), ``rtl/sur_wsh_decide.v`` (only how a clear at
P10 and P11 reaches the checks, and the WASH_LOC write), ``rtl/sur_tbl.v`` (the read stages, the error port and
how it shares with scrub reports), ``rtl/sur_tbl_scrub.v`` (only the drop of a write-back on a write of the same
address), ``rtl/include/sur_defs.vh`` (operation kinds, reason codes, the slot and BUCKET fields), the unit bench
of ``sur_wsh`` (its model of orders, events, reads, clears and retires, its notes of ECC findings, its random
events and the ``ecc``, ``scrub`` and ``overtaken`` scenarios), the unit bench of ``sur_thr`` (its step, the BUCKET clear scenario and the
checks each scenario must reach), and the part of the top-level model that handles table commands.

Not read: ``rtl/sur_wsh_match.v``, ``rtl/sur_lap_join.v``, ``rtl/sur_wot_hash.v``, and the units that drive the
inputs of these two (``sur_evt`` for the stall and launch, ``sur_csr`` for the ``THR_INTERVAL`` write pulse,
``sur_map`` for the group and the account's kill flag, ``sur_vdt`` for ``vdt_reason_p11``). Their outputs were
taken as the port tables of the design give them.

Cases worked
~~~~~~~~~~~~

An order and an event on one wash set and key. A resting sell R of group 9 and symbol 7 holds the last slot of an
entry in way 2 of set 0x023 in sub-table 0. Its cancel ack E launches at *t* and a buy B of the same key at
*t* + 1. E reads WASH_LOC at *t* (data at *t* + 3) and the payload word at its place at *t* + 5. B reads both tag
sets at *t* + 3, which still show way 2 valid, and the same payload word at *t* + 6. At *t* + 10 B is at P9 and
registers the reason without E's close and the reason with it, including the way that E frees. At *t* + 11 E
writes a zero tag into way 2 and a payload word with no valid slot, and ``vdt_commit_p11`` picks B's second reason. B's tag
view at P10 takes E's tag write, so B places its entry at *t* + 12 on the emptied set. A single-bit error that B
read in the tag of way 2 at *t* + 3 is still reported at B's P10, because the reported flags are kept as read,
while the flag that decides is cleared by the write. A double-bit error there therefore decides nothing, as the
specification says of a word replaced by a write ahead.

Two operations in adjacent slots on one set. An order O launched at *t* creates its entry in way 5 of set S at
*t* + 11, and a WASH read of way 5 of S launches at *t* + 1. The read's tags arrive at *t* + 6 and its payload
read goes out the same cycle. At *t* + 11 the read is at P10: its tag view takes O's write for way 5 (valid, key)
and its payload view is replaced by O's word, so the answer at *t* + 12 shows O's entry and slot. An order two
slots behind O with another key hashing to S sees way 5 taken through the same tag forwarding at its P9 and
places itself in another way (case 5 of Requests that meet). ``wsh_random`` and ``wsh_random_tables`` mix reads,
orders and events on 16 sets.

Errors in a word while a write ahead is in flight. A tag write in the cycle of the tag read, or in any later
cycle up to P10, marks the way as overridden, so the read data at P5 is ignored for it. For WASH_LOC, take a
retire of handle *h* at *t* and a close of *h* at *t* + 1. The close reads the old word at its P0. At *t* + 11,
when the close is at P10, the retire writes zero, which replaces the word and clears its error flag, and since
the close is past its payload read it loses its place and frees nothing. The error it read is still reported. A
payload read takes the writes issued at P5, P6 and P7 of the reader from the three-entry history at P8 and the
one at P8 from the bus, and those at P9 and P10 replace the registered view. Every hit clears the flags that
decide and keeps those that report. No gap was found at any distance. ``wsh_overtaken`` puts the reader 1 to 13
slots behind a clear or a retire that rewrites the faulty word.

The scrub and a write of the same word. A scrub read whose address is written in the cycle of the read, or while
its result or write-back waits, drops the write-back, and the finding is reported as read. The writes of a
clear's sweep use the same write port, so they drop a waiting write-back of their address as well. The scrub's findings, however, are formed per
table: the two payload halves and the eight tag ways of a set each report on their own (finding W2).

A WASH table command meeting traffic. A read uses the tags of its set and the payload word of its way, merged as
for an order. It reported and flagged only the tag of the way it names (finding W1). A WASH write raises
``wsh_stall`` from its own P0 until the sweep ends, so no event or command launches behind it, and an order
already past ingress finds the set through the zero tags written at the clear's P11. An ORDER retire runs as a
close of its handle, frees nothing when its WASH_LOC or payload word is double, and writes the WASH_LOC word to
zero.

Several findings in one operation. An order with errors in two ways of one candidate set, or in both halves of
its payload word, gives one finding for each word, because ``sur_wsh_pay`` joins the halves and ``sur_wsh_ecc``
joins the ways of a set. The unit bench's model counted one per way and per half (finding W3).

Errors under traffic. ``wsh_ecc_traffic`` plants single- and double-bit errors in tags, payload words and
WASH_LOC words of the sets and handles in use while the pipeline is idle, then runs 150 random operations over
them, and compares every finding each round, 40 rounds on each of three seeds in ``make test`` (seeds 1 to 6 were
run once and passed). It leaves out two things that the
gate never does and the bench cannot model: a retire, because the bench hands a retired handle out again, and an
event that names a handle whose order is still in the pipeline, which row 25 of Requests that meet leaves free.
Its first runs found two faults in the bench's model (finding W3) and one case that the specification does not
settle (finding W4).

Reset in mid-operation. The stage registers, the sweep, the place of each payload read, the findings register
and the queue pointers reset at once. Registers without a reset (the findings data, the view and history words)
are qualified by flags that do. Every table sweeps to zero before ``wsh_init_done``. In ``sur_thr`` the stage
records, the write history, the session buckets, *R* and *N* reset, and the refill starts again at the next rise
of ``evt_init_done`` with *R* = 0.

A bucket at zero and at its burst. With ``THR_SESS`` = 2 and *R* unchanged, a full bucket (*D* = 0) gives order A
a token (*D* = 1), then order B (*D* = 2). Order C finds ``D'`` = 2, which is not below 2, and fails
``THROTTLE_SESS``. After one refill C's successor finds ``D'`` = 1 and passes. Two orders of one session two
slots apart take the chained deficit at P9, three slots apart the write of P8, four apart the snapshot at P7.
``thr_session`` empties the session buckets and refills them, and ``thr_depth`` runs both kinds empty.

A refill in the cycle of a take. A refill allowed by ``time_ns`` in cycle *c* raises *R* at the end of cycle
*c* + 1, because ``time_q`` holds the time of the cycle before. An order launched in *c* + 1 carries the old *R*,
one launched in *c* + 2 the new. A take at P11 stores *S* as the order's own *R* from its launch, so refills between
its launch and its P11 are counted for the next order and none is lost.

A final reason that rejects after the token. The tokens are taken by ``vdt_reason_p11``: the session token above
``THROTTLE_SESS``, the account token above ``THROTTLE_ACCT``, so an order that fails ``THROTTLE_ACCT`` takes a
session token and one that fails ``REPEAT``, ``REF_STALE`` or a wash reason takes both, as specified. ``ECC``,
the kill reasons and every lower code take none. The order two slots behind picks among eight reasons by the
take flags of P11, so no compare sits behind that reason. ``thr_final_reason`` requires tokens taken by rejected
orders with both buckets run empty.

The repeat window at its edge. With a fingerprint time *t* = 0x1_FFFF_FFF0 and a launch time *T* = 0x2_0000_0010,
the low halves give 0x20 with a borrow, which picks the high half less one (0). A ``REPEAT_NS`` of 0x20 then does
not repeat and 0x21 does, which is ``(T - t) mod 2^64 < REPEAT_NS``. ``REPEAT_NS`` = 0 never repeats, and an empty
fingerprint (quantity 0) never matches. ``thr_repeat`` launches orders at *t*, *t* - 1, *t* + 1,
*t* + ``REPEAT_NS`` - 1 and *t* + ``REPEAT_NS``, and ``thr_wrap`` runs repeats across the wrap of ``time_ns``,
where the low half borrows.

Kill switches against orders in flight. ``CTRL.GLOBAL_KILL`` and the session's bit are sampled at P0 and the
account's flag at P3, so an order launched before a change keeps the old value, which row 17 of Requests that meet
allows. Cancels never get a kill reason. ``thr_kill`` sets and clears all three switches under traffic.

A BUCKET clear near orders on its account. One or two slots ahead of an order, the clear sets ``clear_ahead8``,
which zeroes the merged word at P8 and the deficit and fingerprint at P9. Three slots ahead its write meets the
order's merge at P8, and four to six ahead it is in the write history. The order writes its bucket on top of the
reset word, and the clear at P11 always writes after any earlier order's write. ``thr_clear`` puts orders zero to
three cycles behind clears, also of words with a double-bit error.

Counter wrap. *R* and *S* are 32 bits and ``D'`` uses ``(R - S) mod 2^32`` as the specification says, so a bucket
that has not taken a token for exactly 2^32 intervals reads as if no interval had passed (finding T1).

Findings
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A WASH read reported and flagged only the tag of the way it names. The specification (Words an operation
       uses) has a WASH command use the tag word of its whole set. Stimulus: an entry in one way of a set, a
       single-bit error in the tag of another way of that set, and a WASH read of the entry's way. Expected: one
       WASH finding at the set and ``TBL_STATUS.SINGLE``. Seen: no finding and a clear status. With a double-bit
       error, no ``TBL_STATUS.DOUBLE`` and no ``ECC_DOUBLE`` alarm. A clear and an order already used the whole
       set.
     - Low
     - Fixed in ``sur_wsh_ecc`` and ``sur_wsh``: a read takes the findings and the status from the tags of all
       eight ways of its set, as a clear does. The design's table of ECC reports still names the selected way and
       needs the same change.
     - ``wsh_ecc_word``
   * - W2
     - The scrub reports per table. Singles in the tags of two ways of one set, or in both halves of one payload
       word, give two findings in a pass, where an operation that reads the same word gives one, and the
       specification counts a word once for each read with an error.
     - Low
     - Fixed in ``sur_tbl`` and ``sur_wsh``: the eight tag tables of a sub-table join their walks, the halves
       write back together and stay in step, and the unit forms one finding per word from the scrub results. A
       part of a double word is no longer written back.
     - ``wsh_scrub_word``, ``wsh_scrub``
   * - W3
     - The unit bench's model of ``sur_wsh`` expected one finding per way of a set and per payload half for an
       operation, where the RTL and the specification give one per word. It also took a mark clear of a slot
       without a mark as a write of the payload word, which removed a planted error from the model but not from
       the table, and it counted an error in the payload word of an entry that an order up to five slots ahead
       created, which the order never reads because the tags at its P5 do not show the entry yet. No scenario had
       errors in those places, so none of this showed.
     - Low
     - Fixed in the bench: the model joins the ways of a set and the halves of a payload word, as a clear already
       did, a mark clear writes only when the slot held a mark, and an order reads no payload word of an entry
       created less than six cycles before it, all as in the RTL.
     - ``wsh_ecc_word``, ``wsh_ecc_traffic``
   * - W4
     - A double-bit error in the valid bit or key of the tag of the way that holds an order's entry hides the
       entry, so the order reads no payload word and counts none of its errors. The order is rejected with ``ECC`` either way.
       The specification lists the entry's payload word among the words an order uses when the entry exists, and
       says of the account record that it must read without a double-bit error for the words it names, but gives
       no such rule for the tag.
     - Low
     - The specification (Words an operation uses) now gives the rule for every operation. In ``sur_wsh`` a tag
       that reads with a double-bit error matches no key whichever bits failed, and the result of an order with
       the removal at P10 leaves out the error of the removed way.
     - ``wsh_tag_dbe``, ``wsh_ecc_traffic``
   * - T1
     - The refill counter wraps after 2^32 refills, and a bucket whose mark is exactly that many refills old reads
       as if none had passed. With ``THR_INTERVAL`` = 5 that happens to an account idle for 21.5 s, and for as
       many intervals after that point as its depth the bucket holds fewer tokens than its depth, so a burst is
       throttled early. This is the specification's rule, and the RTL and the models follow it.
     - Low
     - None in the RTL, since the rule is specified. Listed in the known issues as a weakness.
     - None. 2^32 refills are not reached in simulation.
