Protocol models
===============

The ordering rules between the gate and the exchange side, and the slot pipeline that applies them, are checked
with two small Murphi models before the event reconciler and the wash matcher are written. The message model
(``model/order_protocol.m``) follows every order of one account and one symbol through the gate's records, its
egress queues, the links to the exchange side, the exchange's own view and the drop copy. The pipeline model
(``model/slot_pipeline.m``) runs operations cycle by cycle through the slot pipeline on one exposure record and
one index bucket, and compares every commit with a shadow that applies the same operations one at a time in
launch order. Rumur explores every reachable state of each model. A model stops at the first property that fails
and prints the shortest trace it found to that state.

``make model`` runs the models. It needs the Debian package ``rumur`` and fails with a message if it is missing.
Each run copies its model into ``build/model/``, sets the constants that the run overrides, generates the
verifier, compiles it with ``-O2 -mcx16`` and runs it for at most five minutes (``MODEL_LIMIT``) on two threads.
The log of each run is ``build/model/RUN.log``. ``MODEL_SET`` overrides constants for every selected run, so the
two counterexamples below can be seen again with the rules that were in force when they were found::

   make model MODEL_RUNS=order_protocol MODEL_SET=CancelRejectTagged=false
   make model MODEL_RUNS="slot_pipeline slot_pipeline_deep" MODEL_SET=ForwardIndexRemovals=false

The fragment is ``model/model.mk``. It is not part of CI.

Message model
-------------

The gate side holds three order handles with their records, the free list (a FIFO, as specified), the account
exposure (open buy and open sell notional, working count) and the position's open quantities. One group and one
symbol give every live order exactly one wash slot, so the slot (price, side, cancel-pending mark) is kept in the
record. Accepted requests go to the verdict queue, and gate cancels to their own queue. Egress moves the head of
the verdict queue to the session's link whenever there is one, and a gate cancel only when the verdict queue is
empty. The exchange side takes messages from the link in order and answers on the drop copy, which the gate
applies in order. A REPLACE_ACK is applied as two operations, and client requests may be taken between them.

The client may send a new order, a cancel of a SENT or WORKING order, or a replace, at either price. A crossing
request under a cancelling policy marks every crossing slot and queues one gate cancel per slot. The exchange
side may accept or reject every NEW, cancel, gate cancel and replace it receives, and may fill or cancel a live
order on its own. Everything it sends is honest: tokens, leaves and types are those of its own book.

.. table:: Properties of the message model

   ===================================================  ==================================================
   Property                                             Checked as
   ===================================================  ==================================================
   Reserved exposure equals leaves times price          Invariant on open buy, open sell, position open
                                                        quantities, working count and free list
   An event the state does not expect is flagged        An alarm only for an order the gate has closed,
                                                        and only on a CANCEL_REJECT. Asserts where a
                                                        cancel answer is taken for the wrong cancel.
   The gate knows what it has outstanding               CANCEL_SENT, REPLACE_SENT and the cancel-pending
                                                        mark hold exactly while a client cancel, a
                                                        replace or a gate cancel is outstanding
   The gate never releases what the exchange holds      Every order live at the exchange is live at the
                                                        gate, with the same price and at least its leaves
   No forwarded order crosses                           At the exchange, a NEW or replacement that becomes
                                                        live crosses no live opposite order
   A gate cancel never passes its target                A cancel reaching the exchange finds the NEW or
                                                        REPLACE of its order already delivered
   Gate and exchange agree at rest                      With nothing in flight, the same orders are live
                                                        with the same leaves, all WORKING and unmarked
   No deadlock                                          A state with traffic in flight always has a move
   ===================================================  ==================================================

Sizes: three handles, one session, two prices, every order for two shares, four client requests and three fills
or unsolicited cancels per run, generations modulo 3, verdict queue 2, gate-cancel queue 4 with credits for two
cancels per order, links 2 and drop copy 3. Two gate cancels is the most one order can cause with three handles,
because it needs a free handle itself. A side run with two sessions at three client requests passes as well
(table below). At four requests two sessions did not finish within five minutes.

The model leaves out market orders, the REJECT_NEW policy (a crossing order under it changes no state), group
moves, limits and throttles, quantities other than two (a replace changes the price only), execution IDs,
client order IDs and the execution-ID filter, and a noisy drop copy (garbage, duplicates, stale leaves). Events
for orders of other accounts or symbols, reference prices and table commands are not modelled.

Pipeline model
--------------

Every cycle launches one operation or none. New orders and cancels arrive as packets at least two cycles apart,
and an order launches at c2 only if order ingress was ready at its c0. Fills and cancel acks launch in any other
cycle unless the write-buffer stall is asserted. Each operation reads the index bucket at P0, its order record at
P3 and the exposure at P6, takes the writes of the operations ahead of it at P9 (over windows of 11, 8 and 5
slots), is corrected at P10 for the operation at P11, decides at P10 and writes every table at P11. A read sees
every write committed in an earlier cycle and none from its own cycle. Forwarding is by value, so the newest
write of a word wins. Committed operations stay in the model up to P20 only while a later operation can still
take their writes.

There are two client order IDs in one index bucket of one way, and handle *k* belongs to ID *k*. A new order
reserves two shares at a limit of three, so a second order is rejected until the first is filled down. A fill of
one or two shares and a cancel ack close or reduce an order, and the close frees its index way.

.. table:: Properties of the pipeline model

   ===================================================  ==================================================
   Property                                             Checked as
   ===================================================  ==================================================
   Serial equivalence                                   At every commit the reason equals the one the
                                                        shadow gives in launch order
   No update lost or duplicated                         After every commit the index, records and
                                                        exposure equal the shadow's
   Stall takes effect in time                           After a buffer reaches its mark, at most one more
                                                        operation launches
   Stall ends                                           Within 9 cycles of the mark no read is left in
                                                        flight, so every bank goes idle and drains
   ===================================================  ==================================================

Sizes: three operations per run with the stall, and four without it. Four operations with the stall take 15.9
million states and 4 min 41 s, too close to the limit, so ``make model`` runs the two cuts. A stall adds no
launch pattern that idle cycles do not already give, so the deeper run loses nothing for serial equivalence. A
write buffer may reach its mark in any idle cycle.

The model leaves out the wash store, the position sets, the free list, table commands, replaces, acks, cancel
rejects and replace acks, and stale tokens (an event carries the generation that the serial state has when it
launches). The data path of ``sur_tbl`` (bank choice, parking, coalescing, merge) is taken as the specification
states it, because its own unit tests cover it, and the buffer is reduced to the moment it reaches its mark.

Results
-------

The first runs followed the specification and ``doc/design.rst`` as they then stood and found the two
counterexamples below. Both rules were then changed (the gate flag of CANCEL_REJECT in the specification, and
the forwarding of index removals in ``doc/design.rst``), and the models as committed set both constants to the
new rules, so ``make model`` runs the three passing rows below. Times are with two threads on a shared machine,
without the 10 to 15 s that each run spends generating and compiling its verifier.

.. table:: Runs

   =========================  ================================  ======  ============  ==========================
   Run                        Constants                         Result  States        Time
   =========================  ================================  ======  ============  ==========================
   order_protocol             CancelRejectTagged=false          fails   under 60k     1 s, case 1
   slot_pipeline              ForwardIndexRemovals=false        fails   under 300k    3 s, case 2
   slot_pipeline_deep         ForwardIndexRemovals=false        fails   under 1.5M    18 s at most, case 2
   order_protocol             as committed                      passes  3,618,520     73 s
   slot_pipeline              as committed                      passes  619,103       9 s
   slot_pipeline_deep         as committed                      passes  4,540,669     66 s
   order_protocol             tagged, Sessions=2 Requests=3     passes  1,129,949     23 s
   slot_pipeline              fixed, Operations=4               passes  15,882,555    4 min 41 s
   =========================  ================================  ======  ============  ==========================

A failing run stops as soon as one thread reaches the error, so its state count changes from run to run, and
``order_protocol`` stops at either assertion of case 1. The passing runs hit every cover point: a client cancel
and a gate cancel that arrive too late, a rejected gate cancel, a replace reject that returns the original to
WORKING, a fill that meets a replace, and a replace that overtakes a gate cancel on egress.

To see that the pipeline model can fail, we ran the fixed model with one thing removed at a time. Each of these
fails: any forwarding window one slot shorter (10, 7 or 4), no P10 correction, no late launch allowed, a stall
bound of 8 cycles. With gate cancels allowed ahead of verdicts, the message model reports a cancel that reaches
the exchange before its order.

Counterexamples
---------------

Case 1, the answer to a cancel does not say which cancel it answers. A resting order can have a client cancel
and a gate cancel outstanding at once, because a gate cancel does not change the order's state and a marked
order can still be cancelled by its client. The CANCEL_REJECT of either one reaches the gate looking the same.

* Stimulus (a): a sell rests and is acked. A buy crosses it under CANCEL_OLD, so the buy gets ``WASH_RETRY``, the
  sell is marked and a gate cancel is queued and sent. The client then cancels the sell, which goes to
  ``CANCEL_SENT``. The exchange rejects the gate cancel.
* Expected: the sell stays ``CANCEL_SENT`` while its client cancel is open, and only the mark is cleared.
* Seen: the CANCEL_REJECT moves the sell to ``WORKING``. A second cancel or a replace from the client is then
  accepted where ``ORDER_CLOSING`` is due.
* Stimulus (b): a buy rests and is acked. A sell crosses it under CANCEL_OLD, the buy is marked and a gate cancel
  is queued. The client cancels the buy, and its CANCEL leaves ahead of the gate cancel because verdicts go
  first. The exchange rejects the client's cancel.
* Expected: the mark stays until the gate cancel is answered.
* Seen: the CANCEL_REJECT clears the mark. A resent crossing sell gets ``WASH_RETRY`` and a second gate cancel
  for the buy, where the specification promises ``WASH_PENDING`` and no second cancel (``WASH_CROSS`` instead of
  ``WASH_PENDING`` under REJECT_NEW).
* Rule: in the interface specification, Order lifecycle (CANCEL_REJECT takes ``CANCEL_SENT`` to ``WORKING``) and
  the effects list below it, and Wash matching ("When the exchange rejects a gate cancel, its CANCEL_REJECT clears
  the mark"). The event beat has no field that tells the two answers apart, so a rule is missing.
* Fix (``CancelRejectTagged``, now the specification's rule): the exchange side marks its answers to a
  GATE_CANCEL with the gate flag of the event beat. A marked CANCEL_REJECT only clears the mark, and an unmarked
  one only ends ``CANCEL_SENT``.
* Test: both stimuli as directed tests, with the exchange-side model rejecting the chosen cancel, checking the
  order state through an ORDER read and the verdict of the resent crossing order.

Case 2, the index does not forward removals. The microarchitecture forwards only the inserts in flight into the
index read at P0. A close writes its removal at P11, so a new order launched within 11 slots still reads the
closed order's entry.

* Stimulus (a): a new order with key *K* (session and client order ID) is accepted. A FILL of all its leaves (or
  a CANCEL_ACK) closes it in slot *n*. A new order with the same key launches in slot *n* + 1, or in any slot up to
  *n* + 11.
* Expected: the close removed *K*, so the second order is accepted.
* Seen: ``DUPLICATE_ID``.
* Stimulus (b): as (a), with the bucket full and the second new order using another key *K'* of the same bucket.
* Expected: accepted into the way the close freed. Seen: ``INDEX_FULL``.
* Rule: in the interface specification, Launch, timing and serial execution (an order sees every table change
  made by every operation launched before it), and Requests that meet, cases 4 and 5 ("the full cases follow the
  serial count"). The microarchitecture's Forwarding windows table lists only inserts for the index.
* Fix (``ForwardIndexRemovals``, now the rule of ``doc/design.rst``): removals are forwarded over the same
  11-slot window, by bucket and way, like inserts.
* Test: a close followed by a new order with the same key at every distance from 1 to 12 slots, and the
  full-bucket variant.

Other findings
--------------

These do not break a property of the models, but the specification should state them.

* Normal trading raises alarms. With an honest exchange side, the only alarms are ``EV_UNKNOWN`` and ``EV_STALE``
  on a CANCEL_REJECT for an order that has already closed. A client cancel arrives too late when a fill, an
  unsolicited cancel, an exchange reject or a gate cancel closed the order first. A gate cancel arrives too late
  when the order was filled, cancelled by its client or replaced. Requests that meet lists only the gate cancel
  against the client cancel (case 9). Each of these sets ``IRQ_STATUS.ALARM``.
* A client REPLACE of a marked order can leave egress ahead of the order's gate cancel, because verdicts go
  first. The exchange then replaces the order and rejects the gate cancel, and the replacement rests unmarked.
  Nothing crosses, and a resent crossing order gets ``WASH_RETRY`` and a gate cancel for the replacement. The
  retry rule in Wash matching does not describe this path.
* A REPLACE commits two order records at P11 (the original and the replacement), and a REPLACE_REJECT reads the
  replacement and then, through its link, the original, and writes both. ``sur_tbl`` gives one read and one write
  per cycle. The plan does not say how these are made, so the pipeline model leaves replaces out. The
  specification later split the REPLACE_REJECT into two operations that name both tokens, and a REPLACE writes
  the original's narrow pending word instead of its record. Two record
  writes per replace would also exceed the late entries of the write buffer (seven orders and five events in
  flight give 19 writes against 14).
* With the stall registered once between the buffer and the arbiter, at most one order launches after the mark
  is reached. With eleven operations between P0 and P10, a buffer then takes at most 12 more writes, which leaves
  two of the 14 late entries spare as long as no operation writes two words of one table.

Decisions in the models
-----------------------

* An event names the instance of its order by token. An alarm is the right answer only when that instance is
  closed at the gate, and any alarm for a live order fails the model.
* The exchange side may reject any cancel, including one of a live order, because the wash rules already expect
  a gate cancel to be rejected.
* A replace keeps the quantity, so the exchange answers it with the original's leaves as the replacement's.
* Generations wrap at 3. States in which a reused generation meets a token still in flight are dropped, because
  17-bit generations do not wrap within the life of a token.
* One session carries all orders. Every message of an order goes to its own session and the drop copy is one
  ordered stream, so the order between sessions does not change any property. The side run with two sessions
  agrees.
* A crossing order under CANCEL_OLD and under BOTH has the same effect on the tables, so one rule covers both.
* Credits admit a request only while the gate-cancel queue has room for two more cancels.
* The pipeline reads as the specification states: a read returns every write issued in an earlier cycle. The
  windows of 11, 8 and 5 follow from that, and one slot less fails.
* Forwarding takes whole values, so a write that the read already saw and that is forwarded again does no harm.
  A merge of deltas would double count at the window edge.
* A cancel is unknown when the index does not find its key or the record is ``FREE``.
* A new order takes the generation of its handle from the record read at P3, with forwarding. The plan does not
  say where a new order gets the generation for its token.
* The mark of a write buffer reaches the arbiter through one register, and the stall then stops events at once
  and order ingress at the next c0. Packets whose last beat was already taken still launch.
