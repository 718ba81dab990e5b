==========================
Surin-PTR top-level tests
==========================

The top-level testbench drives ``sur_top`` through its ports only and checks every
output against one transaction-level reference model written from the interface
specification. The model executes packets and table commands one at a time in launch
order, which it learns from the state stamp that the gate puts on every verdict, so it
needs no knowledge of the pipeline. Everything runs from one module, ``tb_top``, and a
plusarg selects the test.

Testbench
=========

.. table:: Parts of the testbench (``dv/tb``)

   ==========================  =========================================================
   Part                        Job
   ==========================  =========================================================
   ``sur_tb_model.svh``        Sanitizer with per-session sequence numbers, account,
                               limit, group, symbol and lock tables, kill switches,
                               collars, market bound, the exact 96-bit notional, limit
                               checks, exposures, positions and the working-order index
                               with two-choice placement, handles, generations and
                               tokens, the wash store with its slots, crossing rules,
                               policies and cancel-pending marks, acks and the reports
                               that cancel or close an order, ECC faults, table
                               commands and the registers.
   ``sur_tb_scoreboard.svh``   Pairs each packet with its verdict, replays table
                               commands and register writes in stamp order, checks
                               every egress and reject beat, the latency, the stamp
                               bounds, gate cancels, alarms and notices, and table
                               read-backs.
   ``sur_tb_agents.svh``       Monitor, order and event drivers, output sinks with
                               random and long stalls, and the AXI4-Lite agent with
                               random valid and ready timing. For bulk loads the agent
                               writes the next record and address while the write
                               command before is still busy, and only ``TBL_CMD`` waits
                               for ``BUSY`` to clear. A read command of its own that may
                               still be busy is polled to its end before any
                               ``TBL_DATA`` write, because ``TBL_DATA`` then answers
                               ``SLVERR``. In ``top_axil``, ``sur_axil_bound`` watches the
                               control port and checks the response bound of every
                               transfer.
   ``sur_tb_env.svh``          Sixteen session engines, table loading, reset, the
                               watchdog and the end-of-run checks.
   ``sur_tb_tests.svh``        The tests and the random traffic generator.
   ``sur_tb_tests_wash.svh``   The wash-matching tests.
   ``sur_tb_tests_evt.svh``    The event tests. They keep their own log of alarms, egress
                               beats and event handshakes at the ports, and check
                               outcomes worked out by hand (alarm codes and detail words,
                               order states, exposure and position figures) on top of the
                               model.
   ``sur_tb_tests_reuse.svh``  An index key used again 1 to 12 slots after the close of
                               its order, for every kind of close, in buckets with room
                               and in a full bucket pair.
   Wash-rule tests             ``sur_tb_tests_wash_rules.svh``, the rules of the wash
                               store for payload words that a write ahead replaces and
                               for the wash words of each execution report, with counts,
                               captures and status worked out by hand on top of the
                               model.
   ``sur_top_chk.sv``          Assertions bound onto the ports: payloads held while
                               valid waits, AXI4-Lite handshakes, nothing active in
                               reset, no stream transfer before the init sweep ends,
                               known outputs.
   Unit checkers               The assertions of every unit (``dv/checkers``), the
                               wash matcher and the throttles included, bound in as
                               in the unit tests.
   ==========================  =========================================================

``time_ns`` advances by 3 or 4 ns a cycle, 25 ns every eight cycles, from a start near
1.7e18 ns so that the upper bits are used. Expected CRCs come from zlib through
``dv/c/sur_dpi.c``, so every top-level run compiles its own build, because the
simulator shares no build of a design with DPI-C code. Fields are drawn with ``$urandom``, one call per field, so a run
of 100,000 orders costs no constraint solving.

Matching verdicts
-----------------

Packets leave the ingress port in order and launch in that order, and each output
stream keeps launch order, so the oldest packet without a verdict always owns the head
of one of the two streams. When both heads are present the stamps decide: a head whose
stamp is below the other's must be the older verdict. With equal stamps the packet's
own session, message type and client order ID pick the head, and the model decides
only when both fit. When only one head is present, the scoreboard waits until the
other stream has been ready long enough past c24 of the packet to show that the
verdict is not there.

Before the model runs a packet with stamp (*C*, *E*) it applies the first *C* table
commands and *E* event operations, and it checks both bounds of the specification's
state stamp section. A command whose ``BUSY`` was seen clear before the packet's first
beat must be counted, and one written after the verdict left must not. The model
therefore resolves every interleaving that the stamp resolves. For a ``SYMBOL`` write
the reference time is known only between ``time_ns`` one cycle after the ``TBL_CMD``
write and the launch of the first order that counts it, and the model keeps that
window. An order whose staleness depends on where the time falls in the window takes
the gate's answer, and the window narrows from it. Register writes that act on
packets are made while no packet is in flight, because the specification leaves that
case free.

Checks
======

Every verdict is compared bit for bit, egress beat with ``tdest`` and ``tuser`` or
reject beat, and every packet must get exactly one. Alarms and notices are matched in
any order within the operation that raised them. A memory-error report carries the
value of ``STAMP`` when it was queued, so its stamp is checked only to be at least that
of the operation that found the error. The three invariants are checked
as follows.

- Nothing reaches egress unless every check passed: an egress beat for a packet that
  the model rejects is an error at once.
- Reserved open exposure equals the sum of leaves times price over the working orders:
  at the end of every test the open buy and sell of each account are read through
  EXPOSURE commands and compared with the sum over the model's live records. EXPOSURE
  reads issued during random traffic are compared with the model at their place in
  launch order.
- Egress order equals ingress order within a session: verdicts are matched in launch
  order, so any reordering shows up as a mismatch of the beat's session and client
  order ID.
- No forwarded order crosses, at its launch, a live order of its group on the other
  side. The scoreboard keeps the tokens it has seen forwarded for each group and
  symbol, and for every NEW or REPLACE on egress it looks up the live ones among them
  in the model's order records (a cancel-pending order is still live). This check does
  not use the model's wash store.

Gate cancels
------------

A ``WASH_RETRY`` or ``WASH_CROSS`` verdict that the model gives with cancels queues the
expected GATE_CANCEL beats, with the resting order's side, token, symbol and session
and the stamp of the order that caused them. Gate cancels on egress are matched in
the launch order of their causing orders, and in any order among the cancels of one
order. Each must leave no earlier than c24 of its causing order and after the NEW or
REPLACE beat of the order it cancels. A gate cancel must also not take an egress cycle
from a verdict: when a verdict leaves after a gate cancel, it must not have been due
more than two cycles before the egress transfer that preceded the cancel. At the end
of the run every expected cancel must have left and no other may have.

While a sink has never dropped ``tready``, every verdict must leave exactly 24 cycles
after the last beat of its packet. A backpressured stream may delay its verdicts, but
never before c24 and never more than two cycles after the first cycle in which the
sink was ready and the verdict was due. That cycle is counted from the last egress
transfer of either kind, because a gate cancel that took the output register in a
free cycle stays on the port until the sink takes it and so holds back the verdict
behind it. The reason histogram and the minimum and
maximum latency are printed at the end of every run, and ``TEST PASSED`` only when
no check failed.

A watchdog fails the run when packets wait for a verdict, or a beat waits at ingress,
for 20,000 cycles with no ingress beat and no verdict (``+watchdog=N``). Every run
also has a cycle limit (``+max_cycles=N``).

Slot use
--------

The long runs count, from the ports, how the gate uses the cycles that the orders
leave free. A packet launches in its c2, and a cancel or replace that passed the
sanitizer keeps events out of its c6, where it reads its order record. Every other
cycle is a free slot. An event operation is waiting in a free slot when its beat was
taken at least one cycle before and it has not launched yet, and a replace ack or
replace reject brings two operations.

The stamps of two packets that launch one after the other tell how many event
operations launched between them, and the operations taken up to the first launch,
less its event count, give the backlog at its start. The testbench replays the launch
rule over the slots in between and requires the count of the stamps. Two points are
left open by the specification, so the replay gives a range. An operation whose beat
was taken in the cycle before may launch in the slot or one cycle later ("at the
earliest"), and a cancel or replace that failed the sanitizer may or may not block its
c6.

The table commands sent during these runs are ``LOCATE`` grants and cuts, a few
thousand cycles apart, and in ``top_long_hot`` also the two ``ACCOUNT`` writes of the
long-sale rule. Under the launch rule a pending command waits behind the queued
events, and once it starves it takes a packet's slot, which stalls order ingress. We
keep that from happening the way a deployment can, by pacing the drop copy. From the
``TBL_CMD`` write until a status read shows ``BUSY`` clear, the exchange model offers
no new event beat. The event queue drains within a few free slots and the command
launches in the next one, long before it could starve. The ingress check therefore
requires zero stalled cycles while both outputs are ready, as in every other rate
test.

A hold leaves free slots empty, so the figures count them apart. An interval is held
when a hold (or the four cycles after it, in which a released beat can still be on
its way) overlaps it, or when its two packets differ in the control half of their
stamps, which means that a command launched inside it. Every free slot of a held
interval carried an event operation, carried the command, or was left for a command.
The slots left include those between the launch and the status read that ends the
hold, because the exchange model learns of the end only from that read. A command
does not always need a free slot of its own. It may launch in a c6 that is kept from
events for a record read, and an ``ACCOUNT`` write may launch beside an event. When
an interval holds more operations than free slots, the excess is counted as commands
launched beside, so that the free slots of the held intervals add up exactly.
The replay check still runs on held intervals without a command launch, but not on
those with one, because the replay cannot place the command. The run prints, away
from the holds, the free slots, the share of them that carried an event operation
and the slots in which an operation had waited only one cycle and did not launch.
For the held intervals it prints the number of holds, the free slots, and how many of
them carried events, commands and nothing. The first ten stalled cycles, if any, are
printed with whether a command was pending.

To fill every free slot without reaching the event mark of 32, the exchange model
keeps a beat on the event port, and one more behind it, while fewer than six
operations wait by its own count. It counts them with the same launch rule, corrected
by the stamp of every verdict. When no report is due it sends a fill of a live order,
a reference price of a symbol in use at its current price, or noise.

Tests
=====

.. table:: Tests in ``dv/tb/tests.mk``

   ==========================  ==============================================================
   Test                        What it does
   ==========================  ==============================================================
   ``top_sanitizer``           Every sanitizer reason and their priority: the worked example
                               of the specification, truncation with a descriptor at once
                               behind it, three to five beats without ``tlast``, ``tuser``
                               errors on either beat and a session change, bit flips in every
                               part of the packet, sequence gaps, repeats and the wrap at
                               2^32, every illegal field, and the sessions interleaved at
                               full rate.
   ``top_reasons``             Every later reason that is built, each at its edge where the
                               specification gives one (collar and market bound examples,
                               notional of 2^63 and 2^64, limits at and one above their
                               maximum, a negative maximum position), kill switches against
                               cancels, group moves, duplicate ids across sessions, the
                               order states behind ``ORDER_CLOSING``, priorities among the
                               limit checks, and read-back of every table.
   ``top_full``                Reduced sizes (``ORDERS`` 64, ``INDEX_SETS``, ``POS_SETS`` and
                               ``WASH_SETS`` 16). Nine index keys with the same two buckets
                               back to back, nine positions with the same two sets, then
                               every handle used.
                               Expects ``INDEX_FULL``, ``POSITION_FULL`` and ``ORDERS_FULL``,
                               checks the index way of every record, and reads beyond the
                               configured depths (launched, ``BAD_CMD``).
   ``top_fill_index``          2,048 NEW orders back to back on account 1, where packet *i*
                               has session *i* mod 16 and client order ID floor(*i*/16) + 1,
                               so every session numbers its orders 1, 2, 3, and 16 buys at
                               99.00 and 16 sells at 101.00 go to each symbol, so nothing
                               crosses. Every order must be accepted, with no
                               ``INDEX_FULL``. ``top_fill_index_full`` sends the same stream
                               at full size and ``top_fill_index_all`` 32,768 orders (IDs 1
                               to 2,048 in each session), which take every handle.
   ``top_fill_positions``      Accounts 1 to 256, each in a group of its own, send one NEW of
                               1 share at 100.00 in each of symbols 1 to 8, with random client
                               order IDs and the sessions in turn. Every order must be
                               accepted, with no ``POSITION_FULL``, and every position is read
                               back. ``top_fill_positions_full`` and
                               ``top_fill_positions_all`` send 64 x 8 and 4,096 x 8 at full
                               size.
   ``top_fill_wash``           64 groups of one account each send one NEW in each of symbols 1
                               to 32 (2,048 group and symbol pairs). Every order must be
                               accepted, with no ``WASH_SET_FULL``.
   ``top_order_read_free``     Handles closed by a CANCEL_ACK, by a fill to zero leaves and by
                               an ORDER write, read back through ``TBL_CMD``: each reads as
                               ``FREE`` with its generation and zero in every other bit, and
                               two handles never used read all zero.
   ``top_dense_traffic``       At full size, one order every two cycles on dense keys, with
                               the exchange filling each order so that an event launches in
                               nearly every free slot: accounts 1 to 1,024 on symbol 1, then
                               account 1 on symbols 1 to 1,024, then 64 accounts by 64
                               symbols in symbol-major order. No ingress stall is allowed
                               while both outputs are ready, every verdict is checked, and
                               the books are read back at the end.
                               ``top_dense_traffic_reduced`` runs the same stream at
                               ``REDUCED_SIZES`` up to account and symbol 1,023, where
                               ``POSITION_FULL`` is allowed past the nominal load.
   ``top_random``              5,000 packets from 16 sessions, 5 % corrupted (bit flips,
                               truncation, truncation followed by a good packet, missing
                               ``tlast``, bad CRC, illegal fields, ``tuser`` errors,
                               sequence gaps), cancels and replaces, random and long
                               backpressure on both outputs, and table commands every few
                               hundred cycles: limit rewrites, kill toggles, reference
                               changes, reads of every readable table and LOCATE grants
                               and cuts. 48 pairs get a locate before the traffic. About
                               30 % of the sells go out as short sales, and 15 % of the new
                               orders are short sales on a pair that was given a locate,
                               so some pass and some meet ``LOCATE``. One account in eight
                               is under the long-sale rule. At the end the books are also
                               compared through the memory read-back, locate and open
                               short included.
   ``top_random_start``        1,500 packets of the same flow with every register of
                               ``sur_top`` started at a random value (seeds 1 and 7).
   ``top_long``                The target run at full size: 100,000 packets from 16 sessions
                               on 64 accounts and 512 symbols with both outputs ready, 5 %
                               corrupted, in four quarters with no hot pair, 20 % and then
                               100 % of new orders on one account and symbol, and 20 %
                               again. The drop copy is paced so that an event operation
                               waits in every free slot (see `Slot use`_): the exchange
                               agent's acks, fills, cancel and replace answers and rejects,
                               and when none is due a fill, a reference price or noise
                               (garbage beats, resent reports, answers of closed orders,
                               unknown tokens, mismatched sessions and IDs). The scrub runs
                               throughout. After the first 2,000 packets of each quarter a
                               single-bit error goes into a reserved word of every table
                               that the traffic can keep clear of (ACCOUNT, LIMIT, GROUP,
                               SYMBOL, LOCK, EXPOSURE, BUCKET, EXECID, and both sub-tables
                               of INDEX, POSITION and WASH), and every request that would
                               use a reserved word is drawn again. ORDER, WASH_LOC and the
                               free list get theirs before the traffic with the gate quiet,
                               because the run takes every handle. Requires no ingress stall
                               while both outputs are ready, every verdict at c24, every
                               free slot with a waiting operation used, every planted error
                               found once by the scrub, written back and counted as the
                               model's (within 150,000 cycles after the traffic for those
                               still waiting), and the exposure of every account and every
                               position equal to the model's through the memory read-back.
                               It prints the cycle at which each planted error was found,
                               ``SCRUB_PASSES`` after each quarter, and a line
                               ``LOCATE`` grants and cuts go in every 2,000 to 4,000 cycles
                               under traffic, on pairs clear of the reserved words. At the
                               end the locate and open short of every position must equal
                               the model's. It prints a line ``RESULT long orders=...
                               events=... commands=... free_slots=... event_slots=...
                               command_slots=... commands_beside=... left_slots=...
                               share=... stalls_ready=... locates=... shorts=...
                               scrub_passes=... planted=... found=...``.
   ``top_long_hot``            100,000 orders, cancels and replaces on one account and one
                               symbol from 16 sessions, buys below 100.00 and sells above
                               it, so none crosses, with the pacing of ``top_long``. The
                               exchange model fills 85 % of the new orders in its first
                               report and closes live orders whenever more than six are
                               open, so the 16 slots of each wash side keep turning over.
                               Prints the number accepted and requires at least half, with
                               the rate checks of ``top_long``. It reads its exposure and
                               position back through the control port. Tables as in
                               ``top_scrub_traffic``. 30 % of the sells are short sales,
                               a LOCATE grant or cut of the pair goes in every 2,000 to
                               4,000 cycles under traffic, and the account is under the
                               long-sale rule for the third quarter of the orders. Its
                               ``RESULT`` line is that of ``top_long`` up to
                               ``latency_max``, then ``locates=... shorts=...``.
   ``top_locate_limits``       Short sales up to the locate and one share past it, a pair
                               with no position entry and one with a locate of zero, the
                               rank of ``LOCATE`` behind ``DUPLICATE_ID``, ``OPEN_SELL`` and
                               ``POSITION``, and the long-sale rule against a net position
                               built by fills: an open buy holds nothing, a fill of a long
                               sale moves net and open sell together, a close frees the
                               holding, short sales neither need it nor use it up, and the
                               flag cleared and set again by an ACCOUNT write.
   ``top_locate_wash``         LC1: a resting short sale cancelled by a crossing buy under
                               ``CANCEL_OLD``, whose gate cancel gives side 3. Cancels and
                               replaces that give side 2 for a short sale or side 3 for a
                               long sale fail ``ORDER_MISMATCH``. LC3: a short sale past
                               its locate and a long sale with nothing held, both crossing a
                               resting buy under ``CANCEL_OLD``, are rejected with
                               ``LOCATE`` and ``LONG_SALE`` and send no cancel, and the next
                               crossing order finds the slot unmarked.
   ``top_locate_slots``        LC2 (meeting case 30): locate 150, S1 of 100 working, its
                               fill of 100, and S2 of 100 sent 0 to 11 cycles after the
                               fill, which fails ``LOCATE`` whatever its place. The same
                               with a ``LOCATE`` of -100 on a locate of 150 (case 29), S2
                               sent 0 to 11 cycles after the command's last data word, so
                               that the command launches on either side of S2 and the
                               stamp decides. A replace of
                               a short sale checked on top of the original's open short, a
                               fill of 50 sent 0 to 11 cycles ahead of a replace to 100 or
                               101 (case 34), and a cut of the locate from 1,000 to 300
                               landing among 12 short sales sent back to back (case 33),
                               then closes until a short sale passes again. Every verdict
                               of these cases is also checked against the stamp by hand.
   ``top_locate_cmd``          ``LOCATE`` outcomes: created, found, and ``NOT_FOUND`` for
                               the ninth of nine pairs sharing both position sets, where a
                               short sale gets ``LOCATE`` and a buy ``POSITION_FULL``. LC4:
                               an overfill of 150 on a short sale of 100 leaves the locate at
                               -50, and +50 funds no share. Saturation at 2^47-1 and -2^47
                               by command and by fill, a POSITION write and read of both new
                               fields, a ``LOCATE`` read and addresses past the accounts
                               refused. LC5: a pair not found beside a set with a
                               double-bit error gets ``DOUBLE`` and no entry, a pair found
                               beside one is updated with ``DOUBLE``, and a pair held only
                               in the damaged set is left alone. ``POS_SETS`` 16.
   ``top_locate_ecc``          Single-bit errors in the locate and open short of the way
                               that holds a pair, read back corrected with ``SINGLE`` and
                               met by short sales that pass, and double-bit errors in
                               adjacent bits read back with ``DOUBLE`` and met by a short
                               sale that fails ``ECC``. The CI tier tries eight bits of the
                               two fields, and ``top_locate_ecc_all`` (regress tier) every
                               one of their 96 bits.
   ``top_throughput``          2,000 orders back to back on one account and one symbol.
                               Requires no stall and a latency of exactly 24 cycles.
   ``top_throughput_spread``   The same on one account and 128 symbols, so that no wash side
                               fills up.
   ``top_review``              Cancels, duplicates and replaces 2 to 24 slots after their
                               order, a notional of exactly 2^64, and the reservation of a
                               replace (full new quantity at the new price).
   ``top_limit_inflight``      Orders at full rate on one account while its open buy limit
                               is lowered below the exposure, raised again, then the working
                               and quantity limits lowered. Requires no stall.
   ``top_reset``               Reads, a write and a packet waiting through reset, register
                               reset values during the sweep, a table command issued in the
                               sweep, zero tables after it, ``TBL_CMD`` while busy, refused
                               commands, a reset in mid-traffic and short resets in the sweep.
   ``top_reset_sweep``         The same test with 128 accounts, groups and limits and 1,024
                               symbols, so that MAP ends its sweep long before the other
                               units. No stream port may be ready before every table has
                               swept (``a_sweep_all``).
   ``top_event_port``          A garbage event waiting through reset and a reference price
                               after the sweep.
   ``top_evt_lifecycle``       Every cell of both lifecycle tables of the specification,
                               each on a fresh order brought to its state (``FREE``,
                               ``SENT``, a ``SENT`` replacement, ``WORKING``,
                               ``CANCEL_SENT``, ``REPLACE_SENT``), with the alarm and its
                               detail word and the state read back. Both operations of
                               ``REPLACE_ACK`` and ``REPLACE_REJECT`` are tested apart,
                               the one not under test naming handle 0, which is kept
                               ``FREE``. Then the checks ahead of ``EV_STATE`` in their
                               priority, duplicate execution IDs (the record, the filter,
                               and two beats in consecutive cycles), ``EV_OVERFILL``,
                               every kind of garbage beat, ``ECC_DOUBLE`` from the order
                               record (nothing locked) and from the exposure (the account
                               locked until cleared), and ``EV_STALE`` once a handle comes
                               round again. ``ORDERS`` 256, ``INDEX_SETS`` and
                               ``POS_SETS`` 64, ``WASH_SETS`` 32.
   ``top_evt_fill_replace``    The worked example of the specification step by step (buy
                               100 at 10.00, replace to 10.05, fill 40 of the original,
                               replace ack at 60, 603,000,000 reserved) with EXPOSURE and
                               POSITION read back after every event, then fills of the
                               replacement. A fill of 40 offered 0 to 11 cycles after a
                               replace is queued, so that it launches on both sides of
                               the replace (told by the replace's stamp), each ending at
                               603,000,000. A fill of the whole order on both sides (the
                               replace fails ``UNKNOWN_ORDER``, or is refused by the
                               exchange after the original closed). A cancel of the
                               replacement 0 to 9 cycles after a replace ack, at least
                               one of them between its two operations (meeting case 6).
   ``top_evt_group_move``      An account with three working orders moved to another
                               group: new orders and a replace fail ``GROUP_MOVE`` until
                               a fill, a cancel ack and two fills bring the working count
                               to 0, a cancel passes, and the first order under the new
                               group is forwarded although it crosses a sell of the old
                               group. It and the next orders are wash-checked against the
                               new group, with a gate cancel and its ack.
   ``top_evt_watermark``       Orders back to back with reference prices at one beat a
                               cycle, so that the event backlog reaches the mark and order
                               ingress stops until the burst ends, with every verdict at
                               c24 and every event counted in ``STAMP``. Then egress held
                               for 12,000 cycles while fills and unsolicited cancels close
                               twelve orders, read back before the release, and the orders
                               held at ingress forwarded after it.
   ``top_evt_recycle``         ``ORDERS`` 64, ``INDEX_SETS``, ``POS_SETS`` and ``WASH_SETS``
                               16. 200 rounds that open orders up to 60 live and close a
                               random part of them by fills, cancel acks, unsolicited cancels
                               and exchange rejects. Every token on egress is checked against
                               the free list as the specification builds it (fresh handles
                               first, then in order of freeing, each generation one higher),
                               and answers of closed orders must raise ``EV_STALE`` with the
                               live token or ``EV_UNKNOWN``.
   ``top_close_reuse``         ``ORDERS`` 64, ``INDEX_SETS``, ``POS_SETS`` and ``WASH_SETS``
                               16. Orders closed by every kind of close (a FILL of the
                               leaves, the CANCEL_ACK of a cancel, EXCH_REJECT, UNSOL_CANCEL
                               and the REPLACE_ACK that closes the original), each followed
                               by a new order with the freed key launched 1 to 12 slots after
                               the close. First with room in the buckets, then in four bucket
                               pairs that hold seven live keys each, where the new order
                               takes the same key or another key of the pair and a key right
                               behind it gets ``INDEX_FULL``. The ports do not show when an
                               event launches, so the test first finds the latency from the
                               stamps of orders sent 0 to 4 cycles after an event (two cycles
                               as built), and every new order's stamp must count its close.
                               The exposures and positions are read back at the end.
   ``top_scrub_tables``        A single-bit error in a word of every table (both sub-tables
                               of POSITION, INDEX and WASH, EXECID, WASH_LOC and a free-list
                               entry) and two double-bit words, all planted with the gate
                               quiet, then two scrub passes. Each single is found once and
                               reads back clean, each double is found on every pass and
                               stays, and the counters, interrupt bits, ``ERR_INFO`` and
                               ``ERR_ADDR`` follow the model. ``SCRUB_PASSES`` stays still
                               with the scrub off and clears on a write, and an account
                               whose record the scrub found bad trades once it is rewritten,
                               because the scrub locks nothing.
   ``top_scrub_traffic``       800 orders back to back with the exchange model answering in
                               the free slots and the scrub on, and a single-bit error
                               planted in every table under traffic, in words that no
                               operation uses. No ingress stall, every verdict at c24, and
                               the counts exact.
   ``top_ecc_multi``           Several words of one operation in error at once: 13 in one
                               new order, 4 in one cancel, 6 in one closing fill, one
                               exposure word met by three orders back to back, and three
                               doubles in one order. Every finding is counted, none is
                               dropped, and ``REASON_COUNT[0x48]`` and ``[0x49]`` read the
                               ECC counters.
   ``top_ecc_stall``           512 orders back to back over 64 accounts whose ACCOUNT, LIMIT
                               and GROUP words each hold a single-bit error. Three findings
                               an order against one report a cycle take MAP's reports past
                               their mark, and ingress must stall at least once. Verdicts,
                               ``ECC_SINGLES``, ``ERR_INFO`` and the interrupt follow the
                               model, and every notice that never came is one that
                               ``NOTICE_DROPS`` counted, because the model does not predict
                               drops at the notice queue.
   ``top_thr_session``         Session buckets: a bucket emptied, tokens kept by orders that a
                               later check rejects, the refill, and the bucket turned off.
   ``top_thr_account``         Account buckets, alone and behind the session bucket.
   ``top_thr_repeat``          A repeated order inside and outside ``REPEAT_NS``.
   ``top_thr_kill``            Each kill switch set and cleared between orders, with cancels
                               passing all three.
   ``top_thr_interval``        ``THR_INTERVAL`` written between bursts of random traffic, with
                               both buckets and the repeat window on.
   ``top_thr_wrap``            Session and account buckets left idle past 2^31 refills, past
                               the rewrite of old marks (3 x 2^30 refills and a walk of every
                               account) and past the wrap of the refill counter, with the
                               scrub off and then on, and a bucket emptied after the rewrite
                               that keeps its deficit. The testbench deposits the counter, so
                               no real time passes.
   ``top_reset_scrub``         A reset in mid-traffic with the scrub and the three throttles
                               on, an ID read and a CTRL write issued in the first cycle
                               after ``rst_n`` rises, then the sweep and traffic again.
   ``top_tbl_writes``          Every new table write against the model with its effect on
                               the next orders: an EXPOSURE write that lets a larger buy in,
                               a POSITION write, a BUCKET write that refills a throttled
                               account, an EXECID write after which a repeated execution ID
                               applies, a retire (the key unknown to a cancel, its events
                               ``EV_UNKNOWN`` or ``EV_STALE``, a free handle handed out as
                               before), a WASH write, every ``BAD_CMD`` case, and ``TBL_ADDR``
                               and ``TBL_DATA`` written while a write command is busy, each
                               answered within 16 cycles while the command keeps what it
                               captured.
   ``top_axil``                The control port at reduced sizes, with every transfer
                               checked at the ports by ``sur_axil_bound``: an address or
                               data beat taken within 16 cycles of its valid (counted from
                               the first cycle after the internal reset), and the response
                               valid within 16 cycles of the later handshake. An ID read
                               and an ``IRQ_ENABLE`` write offered as ``rst_n`` rises. A
                               write command held busy by the init sweep, during which
                               ``TBL_ADDR`` and ``TBL_DATA[0]`` writes are taken at once and
                               read back, and ``TBL_CMD`` answers ``SLVERR``. The command
                               writes the account it captured, and the account of the
                               later ``TBL_ADDR`` stays empty. A read command held busy by
                               60 reference prices queued ahead, during which ``TBL_DATA``
                               writes answer ``SLVERR`` and leave ``TBL_DATA`` as it was,
                               ``TBL_ADDR`` is taken and ``TBL_CMD`` refused, and the result
                               is the captured account's record. A VERSION read and an
                               ``IRQ_ENABLE`` write offered in the cycle in which
                               ``s_ord_tready`` rose after the first sweep, in a second
                               sweep of the same length. ``SLVERR`` with zero data for
                               reads and writes of eight unlisted offsets, ``OKAY`` with
                               the write ignored for a partial ``wstrb`` and for read-only
                               registers, and address bits [1:0] ignored.
   ``top_dbe_recovery``        For each kind of word, a double-bit error met by an order
                               (``ECC``, account locked), orders still rejected after the
                               lock is cleared, then the recovery write, the lock cleared,
                               and a new order checked as usual. A reset separates the
                               kinds.
   ``top_wash_tag_double``     A double-bit error in the tag of the way that holds the
                               entry of group 9 and symbol 7, with single-bit errors in
                               payload words. A new order and a replace on the key
                               (``ECC``, no payload finding), orders of two other keys of
                               the set (``ECC``, their own payload words counted), a
                               CANCEL_ACK and a retire (applied, the payload word counted),
                               WASH reads and a WASH write. Then a fill that closes the last
                               slot and a buy of the key 0 to 4 cycles after it, and a fill
                               that does not commit.
   ``top_reason_counts``       Every verdict reason but ``WASH_SET_FULL`` and every event
                               alarm code, with the reject stream held so that alarms are
                               dropped, then ``REASON_COUNT[r]`` for every *r* up to 0x49 and
                               some above against the model, ``NOTICE_DROPS``, the aliases
                               of the ECC counters, clearing writes and
                               ``IRQ_STATUS.ALARM``.
   ``top_evt_reset``           A reset in the middle of orders and events, an event beat
                               offered through the reset and taken only after the sweep,
                               and an ID read issued in the first cycle after ``rst_n``
                               rises. Then normal traffic and the books read back.
   ``top_evt_random``          20,000 packets with the exchange agent answering in the
                               other slots with noise on, in the four quarters of
                               ``top_long`` with 30 % hot orders and table commands, then
                               the exposure of every account and every position compared
                               through the memory read-back.
   ``top_model_check``         The reference model alone, without the gate's results: the
                               specification's worked examples, then the exchange agent
                               with and without noise against the model, where no alarm
                               may come from clean traffic.
   ``top_wash_side``           ``WASH_SIDE_FULL`` for the 17th working price on a side, from
                               either account of the group, for a market order, a
                               replacement and an order that would also cross. A full side
                               sends no cancel, and a cancel-pending slot counts as taken.
                               Another group and another symbol are not affected.
   ``top_wash_set_full``       At full size, 80 keys built so that each has one of four sets
                               of sub-table 0 and one of five of sub-table 1, four keys on
                               each pair, sent back to back. The 72 ways take 72 of them, the
                               expected placement is worked out in the test from the
                               two-choice rule, eight get ``WASH_SET_FULL``, and an existing
                               entry still takes orders.
                               The test picks its sets and keys for the configured wash
                               store, groups and symbols.
   ``top_wash_set_full_256``   The same at the sizes of the layout, where the wash store has
                               2 x 256 sets.
   ``top_wash_policy``         The crossing rules at equal and nearby prices, market orders
                               crossing and crossed, the own account and another account of
                               the group, another group, and replaces. ``REJECT_NEW``, value
                               3, ``CANCEL_OLD`` with ``WASH_RETRY`` and ``BOTH`` with
                               ``WASH_CROSS``, each with the number of gate cancels.
   ``top_wash_pending``        Crossing orders in consecutive slots (meeting case 8): a
                               ``WASH_PENDING`` right behind the order that marked the
                               slots, a new order crossed in the next slot, and no cancel
                               for an unmarked crossing slot while another is marked.
   ``top_wash_s3``             48 resting orders, each crossed by an order in the next
                               slot under ``CANCEL_OLD``, half of them with egress ready
                               30 % of the time. Every resting order leaves egress before
                               its gate cancel.
   ``top_wash_s5``             4,096 groups with one order in each of 8 symbols at full
                               size: 32,768 group and symbol pairs, all forwarded, then
                               ``ORDERS_FULL`` for one more. About five minutes, 49,000
                               cycles of it loading 4,096 accounts at one command every
                               12 cycles.
   ``top_wash_table``          WASH reads through ``TBL_CMD``: the key word of the
                               specification's example (group 9, symbol 7 in set 0x5A5),
                               every slot of several entries with a market slot and a
                               pending slot checked field by field, empty ways of both
                               sub-tables, and a write and an address beyond the depth
                               refused.
   ``top_wash_deadlock``       Egress held for 20,000 cycles (``+hold=N``) while orders
                               that cancel 16 and 8 resting orders are in flight and table
                               commands keep launching, each within 300 cycles. After the
                               release every verdict and all 96 gate cancels leave in order.
   ``top_wash_throughput``     2,000 orders back to back on one account and symbol under
                               ``CANCEL_OLD``, with crossing orders among them. Requires no
                               stall and a latency of exactly 24 cycles, and reaches
                               ``WASH_RETRY``, ``WASH_PENDING`` and ``WASH_SIDE_FULL``.
   ``top_wash_s1``             The S1 sequence with drop-copy events: ack, ``WASH_RETRY``
                               and one gate cancel, ``WASH_PENDING`` on a resend, cancel
                               ack, and the resend forwarded.
   ``top_wash_r3``             A cancel ack followed by a crossing order 0 to 11 cycles
                               later, and on a full side by a new order, each decided by
                               the stamp. At least one crossing order must pass.
   ``top_wash_r5``             A gate cancel and a client cancel of one order, the first
                               answer closes it, a new order takes the slot, and the
                               second answer (an alarm) leaves that slot alone.
   ``top_wash_l4``             A rejected gate cancel clears the mark, so a later crossing
                               order gets ``WASH_RETRY`` and a new cancel. A rejected client
                               cancel leaves the mark, so the next one gets
                               ``WASH_PENDING``.
   ``top_ecc``                 Every single-bit error of one word of each table read back by
                               a table command, 32 double-bit errors per word, single-bit
                               errors in the index found by cancels, and double-bit errors
                               found by orders: the order fails ``ECC``, the account stays
                               locked until software clears it, and the repaired account
                               passes. Errors in exposure, position and order words stay
                               until the word is written again. BUCKET cannot be read by a
                               command, so orders find its errors: single-bit errors
                               pass, and a double-bit error rejects with ``ECC`` until
                               the bits are restored and the lock is cleared.
   ``top_index_overtaken``     ``ORDERS`` 64, ``INDEX_SETS``, ``POS_SETS`` and ``WASH_SETS``
                               16. An order in way 0 of an index bucket, a double-bit error
                               planted in that way, and an EXCH_REJECT that closes the order
                               and so rewrites the way. A cancel or replace of another order
                               with a key in the bucket, or a new order with such a key,
                               launches 1 to 12 slots after the close. From 1 to 11 slots it
                               is rejected with ``ECC``, its account is locked and one
                               ``ECC_DOUBLE`` alarm names the bucket. At 12 slots it is
                               checked as usual.
   ``top_wash_overtaken``      An error in the payload word of a wash entry, met 1 to 8 slots
                               behind the write that replaced it. The event latency is measured
                               first as in ``top_close_reuse``. A CANCEL_ACK counts a
                               single-bit error and removes the entry, and a buy of the key
                               follows. From 1 to 5 slots the buy counts the error again at the
                               old place, and it still finds no entry. A CANCEL_ACK follows the
                               CANCEL_ACK of the other sell of the entry, spaced by reference
                               prices, and counts the error again up to 6 slots. A buy creates
                               the entry in a way whose payload word holds a single-bit or
                               double-bit error, and a sell of the key follows 2 to 8 slots
                               later. Only at 6 slots does the sell count the error, and the
                               double-bit error decides nothing. A sell adds its slot, and the
                               CANCEL_ACK of the resting sell follows 1 to 8 slots later or a
                               replace of it 2 to 8 slots later.
                               ``ECC_SINGLES``, ``ECC_DOUBLES``, ``ERR_INFO``, ``ERR_ADDR`` and
                               the alarms are checked by hand after every case.
   ``top_wash_cmd_overtaken``  WASH reads, WASH writes and retires whose TBL_CMD write falls
                               in a train of rejected orders, 1 to 8 slots behind an order that
                               rewrote their payload word, once with the train back to back and
                               once with one idle cycle after the writer, so that both odd and
                               even distances occur. The writer adds a slot over a single-bit
                               error or creates the entry over a double-bit error. The cycles
                               from the TBL_CMD write to the first cycle in which a command may
                               launch are measured first on the quiet gate. Up to 6 slots the
                               status must give ``SINGLE`` or ``DOUBLE`` for the finding that
                               the counters show, a WASH read returns the word as written and a
                               WASH write empties only the named way.
   ``top_wash_report_words``   Each row of the specification's table of wash words per report,
                               with errors planted in the WASH_LOC word of the handle and in
                               the payload word it names. Closing FILLs (of the leaves and
                               above), CANCEL_ACK, UNSOL_CANCEL, EXCH_REJECT, REPLACE_ACK with
                               and without leaves, REPLACE_REJECT and gate CANCEL_REJECTs, with
                               the slot marked or not, count single-bit errors in both words.
                               ACK, a partial FILL, a client CANCEL_REJECT and reports that
                               fail ``EV_LEAVES``, ``EV_MISMATCH``, ``EV_DUP_EXEC`` or
                               ``EV_STATE`` meet double-bit errors there and must apply or
                               alarm as usual. A double-bit EXPOSURE word leaves both reads in
                               place, a double-bit EXECID set removes them, and a double-bit
                               WASH_LOC word hides the payload word. Reports on a closed
                               handle, whose stale WASH_LOC word and the payload word it names
                               hold double-bit errors, raise ``EV_UNKNOWN`` only.
   ``top_cover_wash``          Every wash outcome under each policy value and on both sides.
                               The 17th buy and the 17th sell price under each policy.
                               ``WASH_PENDING`` under each value, after the group's policy was
                               changed under a slot that ``CANCEL_OLD`` marked. The key order of
                               ``top_wash_set_full`` on accounts of their own, where the eight
                               keys that find both sets full take the four policy values in
                               turn, four as buys and four as sells. Several keys share a
                               group, so the policy is written just before each such order.
                               No gate cancel may follow, whatever the policy.
   ``top_cover_stall``         64 accounts whose EXPOSURE words lie in one bank, one resting
                               order each, then 128 new orders back to back with a fill of a
                               resting order queued for every free slot. The bank takes a read
                               and a write in nearly every cycle, so ``sur_exp`` must ask for
                               the write-buffer stall. Then a cancel back to back and a fill
                               of each of the 48 live orders whose ORDER word lies in one bank,
                               so the cancels read that bank in the even cycles and the fills
                               in the odd ones, and ``sur_wot`` must ask for the stall. Then
                               24 wash entries whose payload words lie in one bank, each with
                               a new buy and a fill that closes one of its two resting buys,
                               and ``sur_wsh`` must ask for the stall. No memory error is
                               planted and no WASH table write made.
   ``top_cover_ecc``           A double-bit error in one word of each of the 14 tables, the
                               free list included, found by one scrub pass with no traffic.
                               Each word must be reported at least once.
   ``top_cover_limits``        200 sells of one account back to back, with the open sell
                               limit lowered below the account's open sell after 60 of them
                               (meeting case 11 on the sell side).
   ``top_cover_arith``         Single-bit errors in eight SYMBOL words, the record of four and
                               the reference word of the other four, met by 512 orders back to
                               back and by table reads of those words between them. Then the
                               same on eight more words with both parts bad, each of which is
                               one word and counts one finding. The reason counters and
                               ``NOTICE_DROPS`` must match the model after each stream, and
                               every register at the end. The stall cycles of ``sur_arith``
                               are printed.
   ``top_cover_wbuf``          One table at a time, traffic that reads one bank in every cycle
                               and writes distinct words of it: buys and fills of one account
                               on symbols whose position sets lie in bank 0 (POSITION),
                               replaces whose old and new keys have their index sets in bank 0
                               (INDEX), cancels of orders whose handles lie in bank 0 with
                               fills of one more such order between them (pending word),
                               fills of one order with execution IDs whose sets lie in bank 0
                               (EXECID), and orders on accounts of bank 0 with BUCKET clears of
                               other such accounts between them (BUCKET). The other tables of
                               each unit see one word or a spread of banks. Each phase must
                               raise the stall request of its own table, which ``tb_top``
                               reads per table.
   ``top_wbuf_coalesce``       48 accounts whose EXPOSURE words lie in bank 0, each on a
                               symbol whose two position sets with it lie in bank 0 and are
                               taken by no other pair. In 24 rounds of 28 orders, their buys
                               on index keys with both sets in bank 0 take every order slot
                               and one-share fills of their resting orders every free slot,
                               so every write meets a read of its bank. A hot account on such
                               a pair takes a write every d slots, d from 1 to 12, and sits
                               on its open buy limit, so each of its one-share buys passes
                               only if every fill ahead of it was applied. A quiet account
                               that takes only orders does the same at other distances, and
                               reads of its EXPOSURE and POSITION words and ``LOCATE``
                               commands launch beside the traffic. EXPOSURE and POSITION must
                               each reach the mark and fall back, no stall request may be
                               left raised after a round, every event beat must be taken
                               once and every verdict must leave at c24. At the end the
                               exposures and positions are read through the control port,
                               and they and the order records from the memory.
   ``top_wbuf_banks``          Fills alone, one a cycle, on 320 resting orders picked by the
                               bank of their handle: runs of 36 distinct handles of bank 0
                               with a hot handle after every d of them (d from 1 to 16), runs
                               of 2 to 40 fills moving over the four banks, with and without
                               idle gaps, and four bank patterns of period 11, under which
                               every record write meets a read of its own bank. Then closing
                               fills on 24 wash entries whose payload words lie in bank 0, one
                               per entry and then the other two of each entry 1 to 12 fills
                               apart, which removes the entries. Last, replaces back to back
                               on index keys with both sets in bank 0, and a new order on such
                               a key followed 1 to 12 order slots later by its cancel and by a
                               second new order with its ID. ``LOCATE`` commands on the pairs
                               being filled launch beside the traffic. ORDER must reach its
                               mark, ``sur_wsh`` must ask for a stall, and the pattern that
                               spreads the fills evenly over the banks must raise no stall
                               request. The hot record and the last one filled are read
                               after every run. At the end the tables are read back from the
                               memory, and the cancelled and every eighth replaced record
                               through the control port as well. The other checks are those
                               of ``top_wbuf_coalesce``.
   ==========================  ==============================================================

Design-review cases
-------------------

.. table:: Review findings and the tests that cover them

   ====  ===========================================================================
   Case  Covered by
   ====  ===========================================================================
   R1    ``top_review``: cancels and duplicates at every distance from 2 to 24 slots.
   R2    ``top_full``: keys sharing both index buckets and positions sharing both
         sets, sent back to back, with the ways read back. ``top_wash_set_full``:
         wash keys sharing candidate sets, back to back, at full size.
   R3    ``top_wash_r3``: a cancel ack one slot ahead of a crossing order and of a
         new order on a full side.
   R4    ``top_evt_fill_replace``: a fill in the slots around a replace of the same
         order, and the worked example of the specification.
   R5    ``top_wash_r5``: the answer to the second cancel of a closed order leaves
         the slot of the order that took its place.
   L1    ``top_limit_inflight``: limit commands launch at full order rate.
   L2    ``tbl_scrub_race`` on the table's scrub port, ``mem_rec_scrub`` for the
         record tables, ``top_scrub_traffic`` with the walks under traffic.
   L3    ``top_reasons``: an account with a working order moved to another group.
         ``top_evt_group_move``: the move completed by fills and cancel acks.
   L4    ``top_wash_l4``: a rejected gate cancel clears the mark and a rejected
         client cancel does not.
   L5    ``top_ecc``: a double-bit error in a lock word, then lock clears.
   L6    ``top_sanitizer``, ``top_random``: packets of three to five beats.
   B1    ``exp_place_full``: 65,536 positions with random keys at full size, none
         refused, every one read back. ``top_place_orders`` (regress tier): 32,768
         orders with random IDs, accounts and symbols at full size, all accepted,
         then one more that gets ``ORDERS_FULL``. ``top_full`` for full buckets and
         sets at reduced sizes.
   B3    ``top_throughput`` and ``top_scrub_traffic``: no ingress stall, in
         ``top_scrub_traffic`` with the exchange model answering in the free slots.
         ``top_long`` (regress tier) with an event in every free slot for 100,000
         packets, and ``top_long_hot`` (regress tier) the same with every order on
         one key, both with ``LOCATE`` commands under traffic and the drop copy
         held while each is pending.
   B5    ``top_limit_inflight``: no stall while limits change at full load.
   S1    ``top_wash_s1``: ``WASH_RETRY`` with one gate cancel, ``WASH_PENDING`` on a
         resend, and the resend forwarded after the cancel ack. ``top_wash_policy``
         covers the reject and the cancels alone.
   S3    ``top_wash_s3``: the resting order two cycles ahead of the order that
         cancels it, with and without backpressure. The scoreboard checks the same
         order for every gate cancel of every test.
   S4    ``top_evt_fill_replace``: a fill of 40 before and after a replace, and the
         replace ack at 60 releasing 40 times the new price.
   S5    ``wsh_full_size``: the full-size wash store in the unit, many groups and
         symbols. ``top_wash_s5`` (regress tier): 32,768 group and symbol pairs at
         full size, none refused.
   M1    ``top_wash_l4`` and ``top_evt_lifecycle``: cancel rejects with and without
         the gate flag.
   M2    ``top_close_reuse``: protocol model case 2, a close followed by a new order
         with the same key at every distance from 1 to 12 slots, and the variant with
         a full bucket pair, with the same key and with another key of the pair.
   LC1   ``top_locate_wash``: the gate cancel of a resting short sale gives side 3,
         and a client cancel with side 2 fails ``ORDER_MISMATCH``.
   LC2   ``top_locate_slots``: a fill, and a ``LOCATE`` of -100, in the slots just
         ahead of a new short sale on the same pair.
   LC3   ``top_locate_wash``: ``LOCATE`` and ``LONG_SALE`` rank ahead of the wash
         reasons and send no cancel.
   LC4   ``top_locate_cmd``: an overfill leaves the locate negative, and a later grant
         covers the deficit before it funds a share.
   LC5   ``top_locate_cmd``: ``LOCATE`` beside a position set with a double-bit error.
   ====  ===========================================================================

Cover points
============

The scoreboard and the monitor sample the covergroups of ``sur_tb_cover.svh``, and
``make coverage`` reads their hits from Verilator's coverage database. Verilator ignores
``binsof`` and returns 0 from ``get_coverage()``, so every cross is plain and no bin is
ignored in the covergroup. The coverage report lists every bin with its hits and the first
tests that hit it. A bin that no test hits must be named in the known issues (section
Coverage) with its reason, or ``make coverage`` fails.

The simulator of ``make test`` gives a covergroup's figures only as totals, through
``get_coverage()``, and writes no database. The testbench therefore counts the hits of every
bin itself and prints them at the end of each run, one line per bin (``cover
cg_case.cp_case.event_queue_mark 480``), and then one line per point with the number of its
bins hit beside the simulator's count of covered bins. When the two counts differ, the run
fails, so the printed hits are those of the covergroups. Under Verilator that comparison is
left out. No target adds up the hits of several runs in ``make test``.

The table names, for each point, the tests whose logs together show every bin of the point
hit, from one run of ``make test TESTS=NAME`` for each test named, with the hits added up by
hand.

.. table:: Cover points (``sur_tb_cover.svh``)

   ======================================  ==================================================  ===========================
   Cover point                             Bins                                                Tests seen to hit them
   ======================================  ==================================================  ===========================
   ``cg_verdict.cp_reason``                Accepted, each sanitizer reason (0x01 to 0x0D),     ``top_reason_counts``,
                                           each later reason (0x10 to 0x34)                    ``top_cover_wash``,
                                                                                               ``top_locate_limits``
   ``cg_verdict.cp_kind``                  New, cancel, replace, other message type            ``top_sanitizer``
   ``cg_verdict.cp_beats``                 Packets of 1, 2, 3, and 4 or more beats             ``top_sanitizer``
   ``cg_verdict.cp_ctl_step``              None, one, or more table commands launched between  ``top_evt_group_move``,
                                           two consecutive packets                             ``top_limit_inflight``
   ``cg_wash.x_policy_outcome``            Each policy (REJECT_NEW, CANCEL_OLD, BOTH, value    ``top_cover_wash``,
                                           3) against each outcome (passed, crossed, pending,  ``top_wash_pending``,
                                           side full, set full)                                ``top_wash_policy``
   ``cg_wash.x_outcome_side``              Each outcome for a buy and for a sell, the 17th     ``top_cover_wash``,
                                           price on a full side among them                     ``top_wash_side``,
                                                                                               ``top_wash_pending``
   ``cg_report.cp_code``                   Each alarm and notice code (0x40 to 0x49)           ``top_reason_counts``
   ``cg_report.x_finding_table``           Single and double ECC finding for each table (0 to  ``top_scrub_tables``
                                           13)                                                 (single), ``top_cover_ecc``
                                                                                               (double)
   ``cg_cmd.x_table_write``                Read and write of each table, WASH, and the other   ``top_tbl_writes``,
                                           table numbers                                       ``top_reason_counts``
   ``cg_cmd.cp_status``                    Done, single, double, not found, refused            ``top_tbl_writes``,
                                                                                               ``top_scrub_tables``,
                                                                                               ``top_ecc``
   ``cg_side.x_kind_side_verdict``         New, cancel and replace with side 1, 2 and 3, each  ``top_random``,
                                           accepted and rejected                               ``top_locate_wash``,
                                                                                               ``top_locate_slots``
   ``cg_gate.cp_side``                     Gate cancels of a buy, a sell and a short sale      ``top_random``,
                                                                                               ``top_locate_wash``
   ``cg_locate.cp_outcome``                ``LOCATE`` found, created, found beside a set with  ``top_locate_cmd``
                                           a double-bit error, not found beside one
                                           (``DOUBLE``), ``NOT_FOUND``, and ``BAD_CMD`` on a
                                           write and on a read
   ``cg_axil.x_write_resp``                ``OKAY`` and ``SLVERR`` of reads and of writes      ``top_axil``
   ``cg_case.cp_case``                     A truncated packet followed at once by a two-beat   ``top_sanitizer``
                                           descriptor
                                           A fill one operation ahead of a replace of the      ``top_evt_fill_replace``
                                           same order, and one behind it
                                           An ACCOUNT write that moves an account with         ``top_evt_group_move``,
                                           working orders to another group                     ``top_reason_counts``
                                           A LIMIT write below the open buy exposure of an     ``top_limit_inflight``
                                           account with packets in flight
                                           The same below the open sell exposure               ``top_cover_limits``
                                           The event queue at its mark of 32 beats             ``top_evt_watermark``,
                                                                                               ``top_cover_stall``
                                           A short sale rejected with ``LOCATE`` and a long    ``top_locate_wash``
                                           sale rejected with ``LONG_SALE``, each crossing a
                                           live order of its group (LC3)
                                           A fill of a short sale that leaves the locate       ``top_locate_cmd``
                                           below zero (LC4)
   ``cg_stall.cp_unit``                    The stall request of ``sur_map``, ``sur_arith``,    ``top_cover_stall``
                                           ``sur_wot``, ``sur_exp``, ``sur_wsh`` and           (``sur_exp``, ``sur_wot``,
                                           ``sur_thr``                                         ``sur_wsh``),
                                                                                               ``top_cover_wbuf``
                                                                                               (``sur_thr``),
                                                                                               ``top_cover_arith``
                                                                                               (``sur_arith``), see below
   ======================================  ==================================================  ===========================

A verdict is sampled when the scoreboard matches it. The wash point takes every NEW and
REPLACE that was forwarded or got a wash reason, with the policy of its account's group,
and counts a short sale as a sell. ``WASH_CROSS`` and ``WASH_RETRY`` are one outcome
(crossed), because the policy picks between them. The fill and replace bins take a fill whose event operation is next to the
replace in launch order, with both last beats within three cycles. The two watermark
points read the gate's own flags (``backlog`` of ``sur_evt`` against ``SUR_EVT_MARK``,
and each unit's stall request) from ``tb_top``, because the ports show all of them
only as one ingress stall.

The side point takes every NEW, CANCEL and REPLACE with a side of 1 to 3 that passed the
framing, ``tuser`` and CRC checks. The two LC3 bins read the model's wash entry of the
order's group after the verdict, which a ``LOCATE`` or ``LONG_SALE`` reject leaves as it
was. A ``LOCATE`` counts as found when the model held the pair before the command in a set
without a double-bit error, and as created when it ended with no status bit and the pair
was new. In one run of each, ``top_random`` alone hit every bin of ``cg_side`` and
``cg_gate``, and ``top_locate_cmd`` every bin of ``cg_locate``.

A unit's stall request rises when one of its write buffers reaches the mark, but also when
its ECC report queue passes its own mark, and in ``sur_wsh`` for the whole of a WASH table
write. A hit of ``cg_stall`` is therefore a write-buffer stall only in a run without memory
errors or WASH writes. ``top_cover_stall`` is such a run, and in ``make test
TESTS=top_cover_stall`` it hit the ``sur_exp`` bin in 125 cycles, the ``sur_wot`` bin in 32
and the ``sur_wsh`` bin in 13. The ``sur_map`` bin
was hit only by the report queue (``top_ecc_stall``). The known issues (section Coverage)
list the bins that no run reached.

``tb_top`` also counts the cycles in which each write buffer of POSITION, INDEX, ORDER,
the pending word, EXPOSURE, EXECID, WASH_LOC and BUCKET holds its own stall request
(``env.table_stalls``), so a test can tell which table reached the mark. In one run of
``make test TESTS=top_cover_wbuf`` every phase raised the request of its aimed table and
of no other.

.. table:: Stall cycles per table in ``top_cover_wbuf`` (``REDUCED_SIZES``)

   ================  ==============  ======================================
   Phase             Aimed table     Stall cycles of the aimed table
   ================  ==============  ======================================
   Position          POSITION        49
   Replaces          INDEX           9
   Cancels           pending word    12
   Fills             EXECID          42
   Orders, clears    BUCKET          7
   ================  ==============  ======================================

The BUCKET phase is built on the stages that the design gives. An order reads BUCKET at
P5 and writes it at P11, both in odd cycles when the orders are two cycles apart. A write meets the read of a later order
in its bank and waits in the buffer, and the buffer drains in the even cycles. A BUCKET
clear launched between the orders writes at P11 in an even cycle and takes that cycle's
drain, so each clear on an account of the same bank leaves one more entry behind. The
test also passed at the sizes of the common coverage set (``POS_SETS`` 256, ``ACCOUNTS``
512), with the same stall cycles.

The two write-buffer tests choose their words from the stages of the design. An event reads
its ORDER record at launch and writes it at P11, so a run of *n* fills in one bank parks at
most *n* - 11 writes, and only a run of 28 or more can reach the mark. An order reads EXPOSURE
and POSITION at P5, six slots ahead of its write, so a hot word written every *d* slots is
read from the buffer from *d* = 7 on and from the pipeline below that. The stamps do not resolve the
place of a table command among the events between two packets (the specification leaves an
EXPOSURE, POSITION or ORDER read while events flow free within the stamp bounds), and the
scoreboard puts such a command ahead of the events taken after its ``TBL_CMD`` write, while
the gate launches every queued event ahead of a pending command. The
reads that launch beside the traffic therefore go to words that only packets change, and
the other commands are ``LOCATE`` grants, which commute with buy fills. The ORDER read-back
from the memory leaves out the state and link of a record whose pending word is set, because
a cancel or replace writes only the pending word, and reads those records through the control
port as well.

.. table:: Stall requests in one run of each write-buffer test (``REDUCED_SIZES``)

   =======================  =========  ==========================  ==========
   Test                     Table      Times raised (and fallen)   Longest
   =======================  =========  ==========================  ==========
   ``top_wbuf_coalesce``    EXPOSURE   43                          20 cycles
   ``top_wbuf_coalesce``    POSITION   49                          21 cycles
   ``top_wbuf_banks``       ORDER      49                          14 cycles
   ``top_wbuf_banks``       INDEX      2                           9 cycles
   =======================  =========  ==========================  ==========

In ``top_wbuf_coalesce`` INDEX never reached its mark with new orders alone, so the index
phase of ``top_wbuf_banks`` uses replaces, as ``top_cover_wbuf`` does. In ``top_wbuf_banks``
the hot runs with *d* of 1 and 2 did not reach
the ORDER mark, although ``STAMP``, polled in a trial run, showed the 72 fills of each
launching one a cycle. Half of those fills are of the hot record, and the specification bounds
the rate at one operation every two cycles only for distinct keys. ``sur_wsh`` asked for a
stall in 21 cycles of the closing fills on one payload bank.

``top_cover_arith`` reaches the ``sur_arith`` bin only through a departure of the RTL
(known issues, section Failing tests). With one part of each SYMBOL word bad, the 512
orders and the table reads between them found 539 errors, which ``ECC_SINGLES`` counted
as the model did, and ``sur_arith`` never asked for a stall. With both parts bad, every
read was reported twice and the queue held ingress for 63 cycles.

The reason histogram of ``top_long`` shows which reasons the random flow reaches.
Reasons that need state the flow cannot build (the full conditions, ``ECC``,
``ACCOUNT_LOCKED``, ``GROUP_MOVE``) are reached by the directed tests.

Property proofs
===============

``make formal`` proves properties of single units with SymbiYosys at reduced sizes. Each proof instantiates
its unit in a harness under ``dv/formal/props``, which reads the RTL through ``rtl/sur.f``, drives every input
that the unit's neighbours would drive as a free input and states their contract as assumptions. The RAM macros
are replaced by models that keep only the words that the reduced size uses and assert that no access reaches
above them, so a unit sees the same RAM as with the full macro. The proofs read the RTL through ``read_slang``,
so their properties are immediate assertions. Every property is also written as a concurrent assertion in the
bound checkers (``dv/checkers``), which runs in the simulator in ``make test``. The decoder has no clock, so
its two assertions are deferred immediate ones, and they are bound in ``mem_ecc`` only, because in the top-level
testbench ``top_ecc`` ran past its time limit with them.

.. table:: Property proofs

   =============  ==========================  ========================  ============  ======================  ========================
   Proof          Property                    Unit and size             Kind          Assertion in            Tests that run it
                                                                                      simulation
   =============  ==========================  ========================  ============  ======================  ========================
   ``secded``     Every single-bit error      ``sur_ecc_enc`` and       k-induction,  ``a_single_fixed`` and  ``mem_ecc``
                  corrected and every         ``sur_ecc_dec``, 64 bits  depth 1       ``a_clean`` in
                  double-bit error flagged                                            ``sur_ecc_dec_chk``
   ``ecc_q``      Every finding taken leaves  ``sur_ecc_q``, two        PDR           ``a_report_order`` and  ``eccq_random`` and
                  once, in order, and every   sources, one scrub                      ``a_lost_refused`` in   every top-level test
                  finding refused raises      source, four entries                    ``sur_ecc_q_chk``
                  ``lost``
   ``wot_free``   The free list gives out     ``sur_wot_free``, two     PDR           ``a_token_held`` in     ``alloc_*``, ``wot_*``,
                  only tokens it holds, once  entries                                 ``sur_wot_free_chk``    ``wotevt_*`` and every
                  per push, and drops none                                                                    top-level test
   ``wot_alloc``  A handle is never given     ``sur_wot_alloc``, two    PDR           ``a_handle_free`` in    ``alloc_*``, ``wot_*``,
                  out while a live order      handles                                 ``sur_wot_alloc_chk``   ``wotevt_*`` and every
                  owns it                                                                                     top-level test
   ``tbl``        A read returns the last     ``sur_tbl``, eight        bounded,      ``a_read_after_write``  ``tbl_*`` and every test
                  write to its address        words of one bit, four    depth 14      in ``sur_tbl_chk``      of a unit with a table
                  issued in an earlier cycle  buffer entries
   ``evt``        The event queue drains at   ``sur_evt``               PDR           ``a_drain`` in          ``evt_*``, ``vdt_frame``
                  one operation a cycle once                                          ``sur_evt_chk``         and every top-level
                  the hold has stood seven                                                                    test
                  cycles
   ``vdt``        Every launched packet       ``sur_vdt``               bounded,      ``a_verdict_c24`` and   ``vdt_frame``,
                  leaves as exactly one                                 depth 27      ``a_verdict_launch``    ``vdt_cancel`` and every
                  verdict beat, at c24,                                               in ``sur_vdt_chk``      top-level test
                  while both outputs are
                  ready
   =============  ==========================  ========================  ============  ======================  ========================

The harnesses restrict the proofs as follows, and what they leave out is covered by simulation only.

- SECDED is proved at 64 data bits in four parts that chain, because no solver finished the double-bit case with
  free data in one step: every single flip of a codeword is corrected, the syndrome of a word with one more flip is
  its syndrome XOR that of the flipped bit, the flags depend on the syndrome only, and every pair of flips of the
  zero codeword is flagged double. Together they give the double-bit case of every codeword, because the code is
  linear.
- The report queue proof takes two operation sources, one scrub source and four entries, and follows one finding
  chosen by the solver from its push to the report port. It does not prove that the queue depths of the units
  are large enough. That depends on the stall contract of the launch arbiter and is checked by the assertion
  ``a_lost_refused`` with the ``lost`` output in every test.
- The free-list and allocator proofs let tokens differ in their low bit only, because both units pass tokens
  through without looking at them except for SECDED, and follow one token or handle chosen by the solver.
  The RAM model holds every written word exactly, so the proofs show no double-bit error.
- The table proof runs a table of eight words of one data bit, four write-buffer entries and one late write,
  with the scrub walk off. It follows one address chosen by the solver.
- The event-queue proof ties the table-command request low and lets the RAM of the queue return any data, so
  every mix of one- and two-operation events is covered.
- The verdict proof holds both outputs ready, so it covers timing and count, and the order of verdicts only as
  far as each leaves at c24. Order under backpressure is checked by the scoreboard of the top-level testbench.
  Notices carry their kind 3 from ``sur_csr``, and accepted descriptors carry a message type of 1 to 3, as the
  sanitizer ensures.

Each proof was checked to fail on a copy of the RTL with a planted fault under ``build/``, as follows.

.. table:: Planted faults that the proofs find

   =============  ================================================================================
   Proof          Fault
   =============  ================================================================================
   ``secded``     ``sur_ecc_dec`` never flags an error in a check bit
   ``ecc_q``      ``sur_ecc_q`` takes one finding more than it has free entries
   ``wot_free``   ``sur_wot_free`` keeps its head after a pop
   ``wot_alloc``  ``sur_wot_alloc`` also pushes to the free list a handle that it puts into the spare
   ``evt``        ``sur_evt`` refills its staged head only in the cycle after the head leaves
   ``tbl``        ``sur_tbl`` returns the bank's word for a read that hits in the write buffer
   ``vdt``        ``sur_vdt`` forms its verdicts one cycle early
   =============  ================================================================================

``make formal`` runs two proofs at a time (``FORMAL_JOBS``) and stops each after ``FORMAL_LIMIT`` seconds, which
fails it.

Coverage
========

``make coverage`` runs the top-level tests of ``dv/tb/tests.mk`` under Verilator with line,
branch and user coverage, so a new top-level test joins it by being added there. It
builds the testbench once per parameter set, in parallel and ahead of the runs, the
full-size build first because it is the longest, and runs each test with the suite's seeds
and plusargs. A run fails as in ``make test``: an error, a non-zero exit,
a missing ``TEST PASSED`` line or a time-out (``COVERAGE_TIMEOUT``, 420 s, or 900 s for
``top_long`` and ``top_evt_lifecycle``). Verilator has
no random start state for one module, so ``top_random_start`` starts every variable of
the testbench at a random value from the seed. Builds and passed runs are kept in
``build/cov``, and a later call makes again only a build whose sources or command changed
and a run whose build or arguments changed or that did not pass. ``rm -rf build/cov``
starts afresh. The target is not in CI.

The unit tests ``mem_crc`` and ``mem_ecc`` also run, with toggle coverage. ``sur_crc32``
and ``sur_ecc_enc`` are XOR networks of continuous assignments, and Verilator gives
continuous assignments no line or branch points. In the coverage data of ``mem_crc``
their only line and branch points lie in the constant functions, which run at
elaboration and are excluded. Their logic is therefore measured by toggle points
instead, merged over the instances of the unit tests, and the report fails when one of
them is not hit. Other unit tests can be added in ``COVERAGE_UNIT_TESTS``. A unit
testbench is built once per file list, because some unit tests set their sizes there.

Parameter sets
--------------

Most of the C++ that Verilator makes of ``tb_top`` is the wash store, whose tiled RAMs,
write buffers and scrubbers are made once per instance and grow with ``WASH_SETS``. The
other table depths change little more than the number of macros a RAM wrapper tiles.
Every set but the full-size one therefore shrinks the wash store as the suite does, to
half its ``INDEX_SETS`` and at least 16 sets, and most tests share one common set,
because each set costs a build.

.. table:: Parameter sets of ``make coverage``

   ==================  ===========================================  ===================================
   Set                 Sizes                                        Tests
   ==================  ===========================================  ===================================
   common              ACCOUNTS 512, GROUPS 128, LIMITS 128,        every other top-level test (43)
                       SYMBOLS 1,024, ORDERS 2,048, INDEX_SETS
                       512, POS_SETS 256, WASH_SETS 256
   small order tables  ORDERS 64, INDEX_SETS 16, POS_SETS 16,       ``top_full``, ``top_evt_recycle``,
                       WASH_SETS 16, the rest at full size          ``top_model_check``,
                                                                    ``top_tbl_writes``,
                                                                    ``top_close_reuse``,
                                                                    ``top_index_overtaken``
   full-size keys      ORDERS 512, INDEX_SETS 128, POS_SETS 64,     ``top_cover_wash``,
                       WASH_SETS 64, the rest at full size          ``top_cover_limits``,
                                                                    ``top_dbe_recovery``,
                                                                    ``top_evt_lifecycle``
   reason counts       ORDERS 128, INDEX_SETS 32, POS_SETS 16,      ``top_reason_counts``
                       WASH_SETS 16, the rest at full size
   full size           every table at full size, WASH_SETS 4,096    ``top_wash_table``,
                                                                    ``top_wash_tag_double``,
                                                                    ``top_wash_set_full``,
                                                                    ``top_long``,
                                                                    ``top_dense_traffic``
   suite's reduced     ``REDUCED_SIZES``                            ``top_locate_cmd``,
                                                                    ``top_fill_positions``,
                                                                    ``top_fill_wash``,
                                                                    ``top_dense_traffic_reduced``,
                                                                    ``top_wbuf_coalesce``
   ==================  ===========================================  ===================================

The common set holds the 1,920 working orders of ``top_throughput_spread``, and it has
fewer accounts than symbols, so that the account sweep of ``sur_map`` ends before the
symbol sweep of ``sur_arith`` as in ``top_reset_sweep``. It replaces the suite's own sizes
of the tests that give smaller ones. A first try with 256 handles (``SCRUB_SIZES``)
showed which tests need more: ``top_throughput_spread``, ``top_limit_inflight``,
``top_thr_account`` and ``top_evt_watermark`` ran out of handles. The other sets hold the
tests that the common set cannot run:

- ``top_full`` and the other tests of the small order tables keep the suite's sizes,
  because they fill those tables.
- ``top_fill_positions`` and ``top_fill_wash`` place 2,048 positions, the nominal load of
  the suite's 1,024 position sets and every way of the common set's 256, and the dense
  traffic runs name accounts and symbols up to 1,023, so they keep the suite's sizes.
- ``top_wbuf_coalesce`` needs 57 pairs whose two position sets lie in bank 0 and are taken
  by no other pair. The common set's 256 position sets hold 64 sets of bank 0 in each
  sub-table, and a trial run there found 49 of the pairs and not the quiet account's eight,
  so it keeps the suite's sizes.
  ``top_wbuf_banks`` passed in a trial run at the common set's sizes.
- ``top_reason_counts`` keeps its own sizes, because it must fill its position and
  index sets, and at 256 position sets it filled none.
- ``top_wash_set_full`` builds wash keys of every group and symbol that hash to chosen
  sets, and met unknown symbols at 1,024. At the sizes of the cover tests it met
  ``POSITION_FULL`` at 64 position sets, so it runs at full size.
- ``top_dbe_recovery`` names accounts beyond 512, and ``top_evt_lifecycle`` waits until
  a handle comes round again, which took longer than 420 s at 2,048 handles. Both run
  at the sizes of the cover tests, and ``top_evt_lifecycle`` has a time limit of 900 s.
- ``top_long`` names accounts beyond 512 and plants errors in order words beyond 512
  handles, so it runs at full size.
- ``top_wash_table`` checks the specification's example key of group 9 and symbol 7,
  which needs the full wash store, and ``top_wash_tag_double`` changes group and symbol
  so that the key keeps its sets at full size. Both run at full size, in the one build
  that keeps the full wash store.

Five top-level tests are left out. ``top_wash_s5`` and ``top_place_orders`` need the
full-size tables and have a time limit of 2,400 s in the suite, far beyond that of
``make coverage``, and so do ``top_fill_index_all`` and ``top_fill_positions_all`` with
their 32,768 orders, whose smaller forms run here. ``top_wash_set_full_256`` is
``top_wash_set_full`` at the layout sizes, which already runs here. All five remain in
``make regress`` or ``make test``.

.. table:: Runs that ``make coverage`` shortens

   ==================  ==================================  =========================================
   Test                Suite                               ``make coverage``
   ==================  ==================================  =========================================
   ``top_long``        100,000 packets, full size          6,000 packets
   ``top_long_hot``    100,000 packets                     6,000 packets
   ``top_evt_random``  20,000 packets                      4,000 packets
   ``top_ecc``         every bit of each table's word      every ninth bit (``+ecc_bit_step=9``)
   ==================  ==================================  =========================================

The shortened runs keep their mix of traffic and checks, and only the count is smaller.

Build and speed
---------------

Verilator turns the gate into about 130 MB of C++, most of it in the tiled RAMs, write
buffers and scrubbers of the wash store, whose code is made once per instance. The
figures of the first table were measured at the layout sizes while other jobs kept the
machine's load between 22 and 35, so their wall times are several times those of an
idle machine, and processor times are the better guide.

.. table:: Coverage builds of ``tb_top`` at the layout sizes

   ===============================  ======  =====================================  ==============================
   Verilator options                C++     Build                                  Speed (``top_sanitizer``)
   ===============================  ======  =====================================  ==============================
   wide expansion to 64 words,      124 MB  Verilator 2.5 min; gcc at ``-O1`` did  not run
   functions split at 20,000                not finish a scrubber file in 36 min
   statements
   wide expansion to 8 words,       96 MB   Verilator 79 s of CPU; gcc at ``-O1``  81 cycles per second of CPU
   functions split at 2,000                 about 18 min of CPU                    (9,250 cycles in 114 s)
   statements
   wide expansion to 64 words,      121 MB  Verilator 93 s of CPU; gcc at ``-O1``  230 cycles per second of CPU
   functions split at 2,000                 over 16 min of CPU, with the           (9,250 cycles in 40 s)
   statements, scrubbers at                 scrubbers at ``-O0`` in 50 s
   ``-O0`` (the target's build)
   ===============================  ======  =====================================  ==============================

With expansion to 8 words, 60% of the run time went to the combinational code of the
write buffers (``sur_tbl_wbuf``), mostly those of the wash store, whose read and drain
selects replicate a select bit across a 1,840-bit word. With expansion to 64 words that
share fell below 10%, and the copying of wide words and the scrubbers of the wash
store lead the profile. The gcc times are partial sums, because some builds were
stopped and resumed: for the second build 648 s for 176 of its 286 objects, and for the
third 921 s for 193 of 287. ``top_reasons`` ran 22,900 cycles in 273 s of CPU on the
second build and in 94 s on the third.

The target's build at the sizes of ``SCRUB_SIZES`` gave 130 MB of C++ in 1,307 files.
Verilator took 66 s of CPU, the scrubbers at ``-O0`` 89 s and the rest at ``-O1`` 839 s,
464 s of wall time with three jobs. On that build ``top_sanitizer`` ran in 16 s,
``top_reasons`` in 51 s and ``top_random`` in 93 s.

The wash store now follows ``WASH_SETS``, and the builds of the second run of the
target (section Results) gave the C++ below. What is left at 16 or 64 wash sets is the
rest of the gate and the testbench, so the sets below 256 cost about the same.

.. table:: C++ of the coverage builds of ``tb_top`` by ``WASH_SETS``

   ==================  ==========  =======  ======  ============================================
   Set                 WASH_SETS   C++      Files   C++ compile at ``-O1``, CPU
   ==================  ==========  =======  ======  ============================================
   full size           4,096       158 MB   1,370   813 s for the objects left after a stop,
                                                    about four fifths of them
   common              256         68 MB    1,257   659 s, likewise
   full-size keys      64          65 MB    1,248   663 s, resumed after a stop
   small order tables  16          64 MB    1,243   780 s, resumed after a stop
   reason counts       16          64 MB    1,247   790 s in one go
   ==================  ==========  =======  ======  ============================================

The scrubbers at ``-O0`` took 49 s of CPU in the build of the reason counts. The
figures are those of a loaded machine, so they say more about the sets against each
other than about an idle one.

On the common set ``top_sanitizer`` ran in 4 s and ``top_reasons`` in 29 s, against
16 s and 51 s on the full wash store at ``SCRUB_SIZES``. Both were measured on a shared
machine, so the comparison is rough.

Exclusions and pass rule
------------------------

Line and branch points of the RTL are merged over all instances of a module. Points can
be excluded only in ``dv/tb/coverage_exclude.tsv``, each with its reason, and at present
they are the constant functions of ``sur_crc32``, ``sur_ecc_enc``, ``sur_mul``,
``sur_ing_residue`` and the two RAM wrappers. Those run only at elaboration, where they
build the masks and tables of a localparam. An exclusion names a function, not a line,
so it follows the function when the file changes, and the report fails when the function
is gone.

The target fails when line or branch coverage is below 90%, when a run or a build fails,
and when the report meets a line it cannot parse or a bin that is neither hit nor listed.
A miss of the 90% goal that is listed in the known issues (section Coverage) as
``coverage line`` or ``coverage branch`` with its best figure is printed as ``UNMET`` and
does not fail the target, in the same way as a known failing test in ``make test``. The
report is in ``build/cov/summary.txt``, with annotated sources in ``build/cov/annotated``.

Results
-------

``make coverage`` passed at commit ``a28d54c``, the RTL of release 1.1, with ``JOBS=6``
on six cores (``taskset -c 2-7``) while ``.ci/run`` ran on the other two. Its eight
builds and 75 runs took 22.4 minutes, and every run passed.

.. table:: Coverage of ``make coverage`` at ``a28d54c``

   ===========  ====================  ======================  ==========================
   Measure      Hit                   Share                   Goal
   ===========  ====================  ======================  ==========================
   lines        653 of 662            98.6%                   90%
   branches     1,336 of 1,356        98.5%                   90%
   cover bins   253 of 254            99.6%                   every bin hit or listed
   ===========  ====================  ======================  ==========================

The one bin that no run hit is the ``sur_arith`` bin of ``cg_stall``, which is listed
with its reason in the known issues.

Before it, ``make coverage`` ran to the end at commit ``ece028c``, the RTL of release 1.1 before the
room under the position limit moved to P7, with ``JOBS=3`` beside ``make regress`` and a
synthesis run. Its seven builds and 75 runs took 2,228 s. 73 runs passed and two failed,
so the target fails.

.. table:: Runs that failed at ``ece028c``

   ==========================  ===============================================================
   Test                        Reason
   ==========================  ===============================================================
   ``top_locate_cmd``          Among the 512 accounts of the common set it found only 6 pairs
                               that share both position sets of its first pair, and it needs
                               9. It now keeps the reduced sizes of the suite under
                               ``make coverage``, which has not been run since.
   ``top_wash_overtaken``      Under Verilator the test could not place a reader one slot
                               behind the writer (order adding a slot, close behind), and
                               stopped. It waited for the order's last beat on a list that
                               another process fills on the same edge, which Verilator ran
                               later. It now takes the beat from the port, and passed alone
                               under the coverage build.
   ==========================  ===============================================================

.. table:: Coverage of ``make coverage`` at ``ece028c``

   ===========  ====================  ======================  ==========================
   Measure      Hit                   Share                   Goal
   ===========  ====================  ======================  ==========================
   lines        650 of 661            98.3%                   90%
   branches     1,336 of 1,356        98.5%                   90%
   cover bins   248 of 254            97.6%                   every bin hit or listed
   ===========  ====================  ======================  ==========================

Five of the six bins that no run hit are those that only ``top_locate_cmd`` hits in
``make test`` (``fill_locate_below_zero`` and the ``double``, ``found_double``,
``not_found`` and ``bad_write`` outcomes of ``cg_locate``). The sixth is the ``sur_arith``
bin of ``cg_stall``, which is listed with its reason in the known issues.

The run before it ended at commit ``806cccb``, with ``COVERAGE_JOBS=2`` on six
cores that other jobs kept at a load between 5 and 15 whenever it was read. The builds
were started at ``73ce9ad`` and, like most runs, finished at ``4c5b339``, which differs
only in the order of the runs. The call was stopped twice and started again, keeping its
builds, so that the runs of the common set went ahead of the three smaller builds. Its
last start ended after 2,057 s with 59 of 63 runs passed. A last call at ``806cccb`` ran
again the four runs that had failed, with ``top_wash_set_full`` and ``top_long`` now at
full size, in 148 s. From the first start to the end the target took about 72 minutes
of wall time. The build times that the target printed, each from the last start of its
build, were 742 s to 928 s for the three smaller sets, 1,358 s for the common set and
1,524 s for the full size.

Of the 63 runs, 60 passed and these three failed.

.. table:: Runs that failed at ``806cccb``

   =======================  ==================================================================
   Test                     Reason
   =======================  ==================================================================
   ``top_wash_tag_double``  The same 8 errors as in ``make test`` at that commit, on
                            ``TBL_STATUS.SINGLE``. The fix of the wash store's status came
                            after this run, and the test passes since.
   ``top_long``             At full size Verilator stopped after the last packet with
                            ``DIDNOTCONVERGE`` (inactive region). At the sizes of the cover
                            tests it planted an error outside the order table.
   ``top_model_check``      The reference model's check printed ``TEST PASSED``, and then
                            ``tb_top`` reported the unknown test ``model_check`` and a null
                            pointer under Verilator.
   =======================  ==================================================================

.. table:: Coverage of ``make coverage`` at ``806cccb``

   ===========  ====================  ======================  ==========================
   Measure      Hit                   Share                   Goal
   ===========  ====================  ======================  ==========================
   lines        635 of 644            98.6%                   90%
   branches     1,296 of 1,318        98.3%                   90%
   cover bins   209 of 213            98.1%                   every bin hit or listed
   toggles      2,240 of 2,240        100%                    every point hit
   ===========  ====================  ======================  ==========================

The toggle points are those of ``sur_crc32`` (1,152) and ``sur_ecc_enc`` (1,088). Both
goals were met. Every module reached all its line and branch points except those
below, which hold the 9 line points and 22 branch points that no run reached, and
``build/cov/annotated`` shows the lines. The report merges the data of every run that
wrote some, failed runs included. ``top_model_check`` and ``top_long`` at full size wrote
none, but the data of the earlier run of ``top_long`` at the sizes of the cover tests,
which stopped at its first planted error, was left in its folder and is merged. The
target now removes that data before a run.

.. table:: Points not reached at ``806cccb``, by module

   ======================  ==============  ===============
   Module                  Lines missed    Branches missed
   ======================  ==============  ===============
   ``sur_ram_sp``          1 of 20         4 of 26
   ``sur_wot_free``        0 of 16         4 of 58
   ``sur_thr_merge``       0 of 11         3 of 26
   ``sur_rec_ram``         3 of 20         2 of 52
   ``sur_tbl``             0 of 19         2 of 32
   ``sur_csr_ecc``         1 of 17         1 of 20
   ``sur_evt``             0 of 29         1 of 52
   ``sur_exp_pos``         0 of 36         1 of 122
   ``sur_thr_check``       0 of 12         1 of 32
   ``sur_vdt``             0 of 38         1 of 78
   ``sur_wsh_decide``      0 of 25         1 of 56
   ``sur_wsh_view``        0 of 2          1 of 22
   ``sur_arith``           1 of 27         0 of 36
   ``sur_exp``             1 of 17         0 of 48
   ``sur_map``             1 of 27         0 of 46
   ``sur_wot_alloc``       1 of 6          0 of 8
   ======================  ==============  ===============

Four cover bins were hit by no run: the ``sur_arith`` and ``sur_thr`` bins of
``cg_stall`` and the crosses of ``set_full`` with CANCEL_OLD and BOTH in ``cg_wash``.
``top_cover_wash``, ``top_cover_wbuf`` and ``top_cover_arith`` now hit all four in
``make test`` (section Cover points), and the target has not been run since.

Fixes of the failed runs
------------------------

The two runs that failed in the testbench or the build were run again alone, each on a
build of the full-size set, while other jobs kept the machine at a load of about 6.

``top_long`` stopped in the book check at its end. The read-back tasks of the table
wrappers, which the testbench calls through ``sur_mem_paths.svh``, wait ``#0`` before they
take the output of their decoder, and Verilator counts every ``#0`` of one time step as
one pass of its inactive region. The book check reads all 2 x 16,384 x 4 POSITION ways in
one time step, and Verilator's limit is 10,000 passes. The inactive region has no trigger,
so no signal failed to settle, and the passes do not run through the RTL's logic. The
Verilator build that the target made gave ``DIDNOTCONVERGE`` in the inactive region after
the ``RESULT`` line, as at ``806cccb``. The same build relinked with the limit at 262,144
read back 64 accounts and 1,808 positions with no difference and passed in 387 s of wall
time (167 s of processor time). On a small design ``--converge-limit`` changed nothing in
the C++ but that constant.
``make coverage`` now builds with that limit, and gives ``top_long`` 900 s.

``top_model_check`` printed ``TEST PASSED`` and then went on, because under Verilator a
process continues after its ``$finish``. It reached the test factory with the name
``model_check``, reported it as unknown, and then called the body of a null test. The
model check and the tests now run in separate tasks of ``tb_top``, and the run passed on
the full-size build with no error. It also passed in ``make test TESTS=top_model_check``.

Both were then made through the target's own rules, after ``make coverage-start``, with
``make -j2 build/cov/run/top_long/seed1/result build/cov/run/top_model_check/seed1/result``.
The full-size build took 770 s and that of the small order tables 660 s, and both runs
passed, ``top_long`` in 172 s and ``top_model_check`` in 15 s.

The three cover tests were made the same way, on the builds of the common set (681 s)
and of the full-size keys (676 s). ``top_cover_wash`` passed and hit ``set_full`` under
each policy value twice. ``top_cover_wbuf`` passed with the stall cycles of the table
above, except BUCKET at 5, and hit the ``sur_thr`` bin. ``top_cover_arith`` failed as in
``make test`` and hit the ``sur_arith`` bin in 63 cycles, so ``make coverage`` will fail
on that run until the RTL counts one finding a word.

Running
=======

``make test TESTS=top_random`` runs one test, and ``make test TESTS=top_long`` the long
one. Unit runs of one testbench and parameter set share one build of the simulator. A
top-level run compiles its own, because its DPI-C code keeps the simulator from keeping
a build, and the compile takes a few seconds. The seed is the simulator's. Useful plusargs are ``+orders=N``, ``+ready`` (no
backpressure), ``+corrupt_pct=N``, ``+cross_pct=N``, ``+max_errors=N`` and ``+verbose``,
and for the event tests ``+hot_pct=N`` (share of new orders on the hot account and
symbol), ``+noise`` and ``+rounds=N`` (``top_evt_recycle``). The reduced
sizes are parameters of ``tb_top`` given with ``-G`` (``-GORDERS=64``). A random start
state is a test variant: ``top_random_start_RANDOM_START := sur_top`` makes the run
script start every register of ``sur_top`` at a random value drawn from the seed.

``make regress`` ran at 0164e81, the current RTL: all 274 tests of both tiers passed with none listed as failing
(12.9 minutes for the tests with four jobs, while layouts and proofs shared the machine), and of the 112 mutants
94 were killed, 16 proved equivalent and 2 waived. The long runs in it are those of ``top_long`` and
``top_long_hot`` with the drop copy held for table commands and zero stalls required.

Error injection uses ``dv/tb/sur_mem_paths.svh``. For each table *T* it defines
``SUR_MEM_INJECT_T(address, bit_a, bit_b)``, a statement that calls ``inject()`` on the
``sur_ram_sp`` holding the word at that ECC address, and ``SUR_MEM_BITS_T``, the stored
bits of that word. BUCKET and EXPOSURE name the ``sur_tbl`` instance of their unit,
which has the same call. The double-bit cases flip neighbouring bits below bit 64, so those
must lie in one SECDED lane. ``+ecc_bit_step=N`` thins the single-bit sweep.

The same file defines ``SUR_MEM_PEEK_T(address, data)`` for the tables the control port
reads. Each gives the record that a table command READ of that address returns in
``TBL_DATA``, with a write still waiting in a write buffer taken ahead of its bank, and
the positions are read a way at a time. The environment serves them as ``peek_mem`` and
``peek_positions`` in the time step of the call, on a quiet gate. ``top_long`` and
``top_evt_random`` compare their books this way at the end of the run, which costs no
cycles, while ``top_long_hot`` and the directed tests still read them through the
control port, one table command at a time.

Tiers and sizes
---------------

``make test`` runs the CI tier, which holds every unit test, every case of the design
review (section Design-review cases) and every top-level test but the long runs.
``make regress`` runs the CI tier and the regress tier, which holds the long and
full-size runs, and is not part of CI. ``make test TESTS=top_long`` runs a test of
either tier.

Most top-level tests of the CI tier run at ``REDUCED_SIZES`` (``dv/tb/tests.mk``), the
depths of the layout build. Every run at reduced sizes also shrinks the wash store
(``WASH_SETS``), to half its ``INDEX_SETS`` and at least 16 sets, so its init sweep
takes about 1,030 cycles at ``REDUCED_SIZES`` against 8,196 at full size.

.. table:: Top-level tests by tier and size

   ========  ==============================================  ================================================
   Tier      Tests                                           Sizes
   ========  ==============================================  ================================================
   CI        ``top_reasons``, ``top_wash_set_full``,         Full size. ``top_wash_set_full_256`` runs the
             ``top_wash_tag_double``, ``top_dense_traffic``  set-full case at ``REDUCED_SIZES``.
   CI        ``top_full``, ``top_evt_recycle``,              ``ORDERS`` 64, ``INDEX_SETS`` and ``POS_SETS``
             ``top_close_reuse``, ``top_tbl_writes``,        16
             ``top_index_overtaken``
   CI        ``top_scrub_tables``, ``top_ecc_multi``,        ``ACCOUNTS`` 512, ``GROUPS`` and ``LIMITS`` 128,
             ``top_reset_scrub``, ``top_axil``,              ``SYMBOLS`` 512, ``ORDERS`` 256, ``INDEX_SETS``
             ``top_cover_ecc``                               and ``POS_SETS`` 64
   CI        ``top_scrub_traffic``, ``top_ecc_stall``        As above, with ``ORDERS`` 2,048, ``INDEX_SETS``
                                                             512 and ``POS_SETS`` 256
   CI        ``top_reset_sweep``, ``top_evt_lifecycle``,     Their own, given with each test in the table of
             ``top_reason_counts``, ``top_cover_wash``,      tests
             ``top_cover_stall``, ``top_cover_limits``,
             ``top_locate_cmd``
   CI        every other top-level test                      ``REDUCED_SIZES``: ``ACCOUNTS`` and ``SYMBOLS``
                                                             1,024, ``GROUPS`` and ``LIMITS`` 256, ``ORDERS``
                                                             2,048, ``INDEX_SETS`` 512, ``POS_SETS`` 1,024,
                                                             ``WASH_SETS`` 256
   regress   ``top_long``, ``top_place_orders``,             Full size
             ``top_wash_s5``, ``top_fill_index_full``,
             ``top_fill_index_all``,
             ``top_fill_positions_full``,
             ``top_fill_positions_all``
   regress   ``top_long_hot``                                As ``top_scrub_traffic``
   regress   ``top_model_check``                             ``ORDERS`` 64, ``INDEX_SETS`` and ``POS_SETS``
                                                             16
   regress   ``top_locate_ecc_all``                          ``REDUCED_SIZES``
   ========  ==============================================  ================================================

At the reduced sizes the random runs fill the order table, because more than 2,048 of
their orders are open at a time. ``top_random`` met ``ORDERS_FULL`` for 471 of
its 5,030 packets and ``top_evt_random`` for 3,427 of 20,107, where at full size
neither met it, so fewer of their orders reach the later checks. The full-size flow of
both is in ``top_long``, which is in the regress tier.

Limits of the model
===================

The model covers what the specification says is built: the wash store, garbage events,
reference prices, and every execution report with its checks, alarms and effects, the
execution-ID filter and the memory errors that reports meet. The throttle model
(``sur_tb_thr_model.svh``) adds the token buckets, the refill counter and the repeat
window. It models the findings of the scrub, but not its rate, so it waits for the
passes it needs and treats ``SCRUB_PASSES`` as unknown. It does not model a memory error
in a symbol record met by a reference price, and it fails a test that meets it. A word
that a write ahead replaced is counted by the readers within the reach of the design's
forwarding table. An order reads the payload word of its wash entry at the place the
entry had six slots before its launch, so the model keeps the entries created and
removed in the last 16 cycles. The model takes the launch of an event as the cycle after
its last beat, unless a test has measured the latency at rest (the tests of
``sur_tb_tests_wash_rules.svh`` do), so an event that waited in the queue can be placed
early. Table commands are taken as never overtaken, which the tests keep true by sending
them while the gate is quiet. The exception is a WASH command or an ORDER write in a test
that has measured the command latency. It takes the first cycle from its TBL_CMD write
plus that latency that no packet takes, which must lie between the packets whose stamps
enclose it, or the model fails the test. At rest an event launches one cycle later than
the model places it by default, so an order one slot past the INDEX window of a close may
still read the way the close rewrote. There the model takes the gate's answer, because a
bad INDEX way decides. An error in the free list is found by the scrub, because the cycle in which the
allocator reads ahead is not visible at the ports. With a
double-bit error in a position set, ``NOT_FOUND`` of a POSITION read is not checked,
because it depends on the stored word. A free slot or a way without an entry is
compared by its valid bit only, because the specification does not say that a removal
clears the rest.

Short sales take the sell side of the wash store, so they count toward the cap of the
sell side. The locate grants of the random flow go to pairs of the set-up accounts and
symbols, a quarter of them to the hot pair, and in ``top_long`` they avoid the position
sets that hold planted errors, because a ``LOCATE`` reads both sets of its pair.

The random flow keeps at most 15 requests per group, symbol and side, counting every
request it sent, because in ``top_random`` no order closes. With the exchange agent
closing orders the cap is only conservative, and orders on the hot account and symbol
ignore it, so the event runs meet ``WASH_SIDE_FULL`` there. Each symbol takes orders on
one side, except that 5 % of new orders (``+cross_pct=N``) take the other side, and the
groups cycle through the four policy values, so the random tests meet ``WASH_CROSS``,
``WASH_RETRY``, ``WASH_PENDING`` and gate cancels under backpressure.
