Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

None at present.

Features not built
------------------

None of the specification at present. The reference model does not model the scrub rate that the specification
gives (section Scrub). It treats ``SCRUB_PASSES`` as unknown and waits for the passes it needs. ``top_long`` prints
the passes and the cycle at which each planted error was found, but checks them against no rate.

Targets measured in part
------------------------

- The scrub rate under full load. In the 100,000-order run of ``top_long`` (``make test TESTS=top_long``) at full
  size, ``SCRUB_PASSES`` read 0, 1, 1 and 2 after the four quarters, so two passes ended in 201,368 cycles of
  traffic (``make regress`` at 0164e81), which is consistent with the floor of 65,536 cycles a pass that the
  specification gives. All 56 single-bit errors planted under traffic were found during it, between 72 cycles
  (LOCK) and 73,614 cycles (SYMBOL, whose two parts walk together) after they went in, and every error of the quarter with every new order on
  one account and symbol was found within that quarter. No walk was therefore seen to stop. The ports do not show
  whether one stopped for a while, and no test holds one key in every slot for long, which is what the
  specification names as the case in which a walk stops.
- The no-stall target with table commands under traffic is met by how the testbench drives the gate. Under the
  specification's launch rule a pending command waits behind the queued events, and after ``SUR_CTL_STARVE``
  cycles it takes a packet's slot, which holds order ingress. The long runs send ``LOCATE`` commands while the
  orders flow (and ``top_long_hot`` also two ``ACCOUNT`` writes), and from each ``TBL_CMD`` write until a status
  read shows ``BUSY`` clear the exchange model offers no new event beat, as a deployment can do at its drop-copy
  source. In ``make test TESTS="top_long top_long_hot"`` at full length, ingress never stalled while both outputs
  were ready, and every verdict came at c24. The holds cost event slots, as the table shows. No test sends table
  commands under traffic with the drop copy left running at full rate, which is where the stall can happen.

  ===================================  ===============  ===============
  Figure                               ``top_long``     ``top_long_hot``
  ===================================  ===============  ===============
  Packets                              100,643          100,000
  Stalled cycles, both outputs ready   0                0
  ``LOCATE`` commands under traffic    61               64
  Other table commands under traffic   0                2
  Short sales forwarded                1,992            1,671
  Free slots                           100,116          99,999
  Free slots that carried an event     99,513           99,357
  Free slots that carried a command    56               64
  Free slots left for a command        547              578
  Commands that took no free slot      5                2
  ===================================  ===============  ===============

  A command needs no free slot of its own when it launches in a c6 kept from events for a record read, or when an
  ``ACCOUNT`` write launches beside an event. Away from the holds every free slot carried an event operation. At
  the end the locate and open short of every position equalled the model's (13,548 positions through the memory
  read-back in ``top_long``, the hot pair through the control port in ``top_long_hot``).

Timing
------

``make synth`` passes at 182927d, the current RTL, in a clean clone: every run meets the 3,125 ps clock on the
synthesis estimate of the layout. The margins below are that run's, made while layouts and the regression shared
the machine. The estimate moves by tens of picoseconds with small changes anywhere in a unit (the same path of
``sur_tbl`` gave +118 ps and +29 ps in two runs between small edits), so a margin under about 50 ps is no promise
that the next change keeps the run passing. The unrepaired figures time the netlist as written, with an ideal
clock and no buffers added, and are not a pass criterion.

=========  =============  ==========================================================================  ======================
Run        Estimate (ps)  Latest path                                                                 Unrepaired, logic (ps)
=========  =============  ==========================================================================  ======================
full       +142           ``u_wot.u_decide.u_commit.wr_alloc`` into ``u_exp.u_acc.chain_record10_q``  +307
layout     +125           Bank row select of a wash payload table into its ``rd_double_q``            +50
sur_ing    +732           ``evt_order_hold`` into ``ing_busy``                                        +769
sur_evt    +224           ``ing_valid_c2`` into ``op_stamp_p0``                                       +447
sur_map    +283           ``u_account.rd_double_q`` into the report queue                             +605
sur_arith  +88            P5 quantity into the notional multiplier                                    -108
sur_wot    +67            ``ctl_addr_p0`` into ``u_decide.u_commit.reason_closed_q``                  +10
sur_exp    +12            ``vdt_commit_p11`` into ``u_acc.chain_record10_q``                          +38
sur_wsh    +130           Bank row select of a payload table into its ``rd_double_q``                 -83
sur_thr    +34            ``vdt_reason_p11`` into the BUCKET bank write data                          +257
sur_vdt    +255           ``map_reason_p10`` into ``reason_p11``                                      -52
sur_csr    +172           ``u_axil.aw_addr`` into a verdict counter                                   +258
sur_tbl    +48            ``rd_addr`` into ``scrub_ready``, input to output                           +175
=========  =============  ==========================================================================  ======================

``make pnr`` synthesizes each block again at its layout depths and stops when that estimate is negative. At
182927d the layout-depth runs gave ``sur_exp`` +44 ps and, at 0f98401 on the same RTL of ``sur_wot``, ``sur_wot``
+11 ps (``make synth-one RUN=sur_wot:sur_wot:pnr/params/sur_wot.f SYNTH_SDC=syn/sur_wot.sdc``). The thin margins
of ``sur_exp`` (+12 ps at full size) and ``sur_wot`` (+11 ps at layout depth) sit on the P10 loops between the two
units, where a late input picks among results worked out for both of its values.

The multipliers are the other kind of unrepaired miss. The first stage of ``sur_mul`` multiplies every pair of
16-bit operand chunks as 17x17 signed numbers in one cycle, and each operand bit reaches every multiplier of its
chunk on an unbuffered net, which the estimate counts as buffered.

Synthesis trades every picosecond of spare time for area, so an adder that has time builds as a ripple chain and
a small change elsewhere can leave it too slow. The refill counter of ``sur_thr``, its bucket merge and the
position room of ``sur_exp`` each missed that way, and each now caps the length of its carry chains (design,
sections Refill counter, Buckets and fingerprints, and Exposure and positions).

Gate-level simulation
---------------------

``make gate-sim`` runs ``tb_top`` and the start-from-X testbench ``tb_gate_reset`` on a synthesized netlist with
the ASAP7 cell models of the platform and our macro models, from the simulator's unknown start. The netlist's top
is wrapped in ``dv/gate/sur_top_gate.sv``, so the testbench runs unchanged, with these limits.

- The stall cover points of ``tb_top`` read internal signals that the netlist does not keep. The wrapper ties them
  idle, so no stall bin is hit at gate level.
- The error injection of ``tb_top`` reaches into the RAM instances by their RTL paths. The gate-level build defines
  ``SUR_MEM_PATHS_STUB``, so a test that injects errors cannot run on a netlist.
- ``make gate-sim`` now gives ``tb_top`` the netlist's wash-store size (``WASH_SETS``) with the other sizes. The
  netlist runs below were made before that, when the testbench modeled 4,096 sets against a netlist of 256, and
  they have not been repeated since. ``sanitizer`` passed at 256 sets then, and its symbols rotate so that no side
  of a wash entry fills up.
- Only ``sanitizer`` and ``gate_reset_x`` have been run on a netlist, each on the full-size netlist of ``make synth
  SYNTH_RUNS=full`` and on the layout-size netlist of ``make synth SYNTH_RUNS=layout``, both from the RTL of 755f634.
  Both passed on both. To show that ``gate_reset_x`` can fail, it was run by hand on a copy of the layout-size RTL
  with the reset of the read valid of ``sur_csr_axil`` removed, and it failed with 11 errors, the first at the
  first falling clock edge in reset.

Equivalence of synthesized netlists
-----------------------------------

``make eq-synth`` synthesizes each unit with its inner stages and proves the netlist equal to the RTL, with the
macros compared at their pins. The proofs of ``sur_evt``, ``sur_vdt`` and ``sur_wot`` let the netlist take any value
where the RTL reference holds x (the equivalence checker's option is named in the tools README). In ``sur_evt`` and
``sur_vdt`` such an x is the default of a case that gives no value for every arm. In ``sur_wot`` it is also the read
of the twelve report FIFOs of its ECC merge, whose flop arrays have depths that are no power of two. These three
passes say less than the others. Since 2f2bedf such a FIFO reads zero past its last entry, which no pointer reaches
from reset, so its x is gone and a routed netlist, proved with every x of the RTL bound, can pass there (tools
README, section Equivalence).

- Nine of the eleven units were proved on the RTL of release 1.0: ``sur_evt``, ``sur_ing``, ``sur_arith``,
  ``sur_csr``, ``sur_vdt``, ``sur_tbl``, ``sur_map``, ``sur_thr`` and ``sur_wot``. Each was synthesized by ``make
  synth-one RUN=UNIT:UNIT SYNTH_STAGES=1`` and proved with the arguments of ``make eq-one``, one at a time, so the
  figures are not of one ``make eq-synth`` run. Only ``sur_evt`` and ``sur_ing`` went through ``make eq-synth``
  itself.
- Of the units that the Toeplitz hash changed, ``make eq-synth`` proved ``sur_ing`` at d749da1 (51 s) and
  ``sur_evt`` at 5f74e13, whose RTL has not changed since (5 s, with x of the RTL open in one place). The proof of
  ``sur_wot`` at d749da1 ended with no answer after 1,253 s, on a machine that a layout, a second proof and the
  regression shared: the checker found no relation between the registers and left out the stages' ladder, which
  had passed its share of time and memory. On the same RTL with the earlier hash matrices (d4ade3d) it proved
  equal in 446 s. At 0164e81 it again ended with no answer, after 1,038 s, so ``sur_wot`` is not proved on the
  current RTL. ``sur_exp`` and ``sur_wsh`` were not run again.
- ``sur_exp`` (658,899 cells) gave no answer within the one-hour budget, on a machine that gave it under half a
  core. An undecided proof fails, so ``make eq-synth`` fails on it.
- ``sur_wsh`` has not been proved. Its unit run with stages was stopped after 21 minutes, to leave the machine to
  ``sur_wot``, whose proof then took 1,281 s under a budget of 2,100 s.
- The whole gate has not been proved. At layout size it has 3.76 M cells, and its synthesis run needs about 10 GB.
  The one run with stages at that size was ended by the out-of-memory killer at 10.0 GB on the shared machine, so
  there are no stages to guide a proof of the gate.
- Routed netlists are proved only through ``make pnr-equiv`` (section Layout). ``make eq-one`` also takes one,
  with ``EQ_IGNORE`` for cells without function, but that has not been tried.

Layout
------

``make pnr`` lays out every unit (README, section Layout) and fails, because ``sur_wsh`` cannot yet be laid out to
the end (below, "Wash store by parts"). At 420f6e1, on the RTL of 182927d, eight units pass: every net routed, no DRC
violation, no negative slack at either corner and the routed netlist proved equal to the RTL. ``sur_exp`` and
``sur_wot`` do not pass on it. ``sur_wot`` misses hold at the fast corner by up to 16.5 ps at 45 write-data pins
of its INDEX macros with a hold margin of 50 ps, though its routed netlist is proved equal to the RTL. ``sur_exp``
routed with no DRC violation, but its last step stopped when the disk filled, so it has no final timing and no
proof. Its last finished layout, of d749da1 by the flow half of ``make pnr-layout`` run by hand, met every
criterion. A larger hold margin for ``sur_wot`` and a rerun of ``sur_exp`` with room on the disk were not tried.
These blocks are not laid out:

==========  ========================================================================================================
Block       Reason
==========  ========================================================================================================
sur_top     At the sizes of ``syn/layout_params.f`` the wash, order and exposure units alone come to about 3.5
            million cells, far past what one layout can do on our machines. It has not been laid out with the
            units as macros either, because ``sur_wsh`` has no layout. Its own logic is the two flops of the
            reset synchronizer.
sur_wsh     Laid out by parts, whose blocks are laid out and proved, but the unit around them has not been
            laid out to the end (below, "Wash store by parts").
==========  ========================================================================================================

The layout constraints time a unit's ports from the clock's arrival at one of its own registers, the first by
name, at each corner (README, section Layout). This stands for a sending or receiving register in another unit on
the same tree. The skew between that register and the rest of the block is timed, but the skew between two units
of the chip is not, and only a layout of the chip can time it.

Hold repair adds many buffers on short paths, against the 60 ps of clock uncertainty and the skew of the tree, and
roughly doubles the cells of the table units. The hold margins of ``sur_exp`` (40 ps), ``sur_wot`` (50 ps) and
``sur_tbl`` (80 ps) are what their macro write-data paths needed after routing, and they leave only 2 to 13 ps of
hold at the fast corner in the README's table, so a change of the RTL can need more. The hold paths behind the
buffers were not sorted by kind.

The macro libraries have one timing view, which the flow uses at both corners.

The equivalence proofs of the routed netlists compare registers freely, not one to one, let the RTL start in
whatever state serves, and compare each macro at its pins only (tools README, section Equivalence). They say
nothing of the clock tree's glitches.

The power grid lacks vias between M4 and M5 beside macros in some blocks (PDN-0110 in the grid's log). In the runs
of 420f6e1 the log names 434 in ``sur_tbl``, 165 in ``sur_thr`` and none in the other six. The layout of ``sur_wot`` at 31d6899 lacked 656. The
grid is checked by nothing but the router's DRC, and IR drop was not looked at.

Wash store by parts
~~~~~~~~~~~~~~~~~~~

At the depths of ``pnr/params/sur_wsh.f`` the flat unit has 2,530,201 cells, and the floorplan alone took 7 GB,
so ``sur_wsh`` is laid out around its tables (README, section Layout). The four payload tables hold 440,000 of
the cells each after synthesis and the sixteen tag tables 45,000 each, which leaves 94,325 cells and 25,214
registers to the unit itself. Because a black box goes by its module, the location table ``u_loc`` is a block
too.

Three things keep the unit from a finished layout:

- Each block routes up to M7, and its abstract covers every layer it uses, so the unit's power grid cannot
  reach the block's M6 pins through M7 and the grid step stops. The flow's own way for hierarchical ASAP7
  designs routes the blocks up to M5 only, with the block grid of the platform, so that the unit's M6 stripes
  meet the block's M5 pins. That has not been run, and the payload table, whose global route used M6 more than
  any other layer, may then need a larger die.
- With a grid that leaves the blocks unconnected, which was run only to see how far the rest would go, the
  unit misses setup by far. After global routing (overflow of 8 tracks) the estimate at the slow corner gave
  a worst slack of -2,289 ps, a total of -9,007 ns and 8,198 failing endpoints, while hold was met. The worst
  endpoints are block inputs on paths that leave one block and come back into it or its neighbours within the
  cycle: ``scrub_word_single`` of the payload tables, which the unit forms from ``scrub_part_single`` of both
  halves, ``scrub_join`` of the tag tables, which it forms from ``scrub_ready`` of the eight ways, and
  ``wr_data`` of the payload tables. Each block met the chip's budget at its ports, but a path through the
  unit and back into a block crosses two such budgets in one cycle, so these ports need budgets of their
  own in the blocks' constraints, or registers. Repair after the tree put 126,557 buffers into the unit's
  long wires. Global placement took 25 minutes, the clock tree 8 minutes at 19.4 GB and global routing
  5 minutes at 21.7 GB, close to what the machine has. Detailed routing ended after 7 minutes with 544
  violations, most of them spacing and line-end rules on M4 and M5, and 12 shorts, and extraction then kept
  no parasitics for 21 nets that touch another, so the run stopped before its final timing (52 minutes in
  all).
- The payload table missed hold at the fast corner by 3.7 ps (README, section Layout), and the 40 ps margin that should
  mend it has not been run.

The blocks and the unit ran on the RTL of 31d6899. The request cycle of ``sur_tbl`` and the P5 to P10 logic of
``sur_wsh`` have changed since, with their ports as before, and none of these layouts was run again.

A block's timing view cannot serve synthesis of the unit, because synthesis refuses a box beside a Liberty cell of
the same name (tools README), so the estimate of the unit takes its guesses for the blocks' ports. Writing the two
timing views of the payload table took 18 minutes.

Order and exposure units
~~~~~~~~~~~~~~~~~~~~~~~~

A bank of ``sur_tbl`` holds a quarter of the table, and ``sur_ram_sp`` builds it in flops when it has 4,096 bits or
less. The depths in ``pnr/params/sur_wot.f`` and ``pnr/params/sur_exp.f`` keep every table of the two units in
macros. The least depth that does so follows from the word, data and check bits together:

=========  ========  =====  ====================  ==========  ============  ===================================
Table      Unit      Word   Least depth (bank)    Depth used  Bank (bits)   Macros
=========  ========  =====  ====================  ==========  ============  ===================================
INDEX      sur_wot   100    256 sets (64 words)   256         64 x 100      32 ``fakeram_256x128``
ORDER      sur_wot   432    64 (16 words)         1,024       256 x 432     8 ``fakeram7_256x256``
Pending    sur_wot   25     1,024 (256 words)     1,024       256 x 25      4 ``fakeram7_256x32``
Free list  sur_wot   40     any                   1,024       1,024 x 40    8 ``fakeregfile_128x64``
EXECID     sur_wot   158    fixed                 2,048       512 x 158     40 ``fakeram7_256x32``
EXPOSURE   sur_exp   252    128 (32 words)        128         32 x 252      4 ``fakeram7_256x256``
POSITION   sur_exp   1,428  16 sets (4 words)     1,024       256 x 1,428   48 ``fakeram7_256x256``
=========  ========  =====  ====================  ==========  ============  ===================================

``ORDERS`` sizes both the order records and the pending words, and the pending word sets its floor, because 512
orders give banks of 128 x 25 = 3,200 bits. The free list is a ``sur_ram_1r1w``, which has no flop form. The
EXECID filter has 2,048 sets at every size (``SUR_EXECID_SETS``), so it cannot shrink, and it stays in macros.
``SYMBOLS`` sizes no table of ``sur_exp`` and stays at 1,024.

``POS_SETS`` stays at 1,024 because synthesis misses the clock on its estimate below that, which stops ``make
pnr-one``. With ``ACCOUNTS`` at 128 it missed by 149 ps at 32 sets, 225 ps at 256 and 184 ps at 512, each time
on the path from ``wot_ev_close_p9`` into the P10 record of ``u_pos`` (``own_record10_q``), and met with 37 ps at
1,024. Every one of those depths had the same 32 POSITION macros. Release 1.1 added the locate and open short to
the position word, which made the POSITION word 1,428 bits with its check bits (996 before), so 1,024 sets now take
48 macros. The synthesis and layout figures of this section are from before that change and were not repeated.

The size of the two units does not come from flop banks but from their write buffers, whose 32 entries the
specification fixes at every depth, so smaller depths save little.

Checks not run
--------------

- Coverage is not in CI. ``make coverage`` passed at commit ``a28d54c`` (test plan, section Coverage, Results),
  with all 75 runs passed, 98.6% of line points and 98.5% of branch points reached against a goal of 90% each, and
  253 of 254 cover bins hit. It has not been run since the Toeplitz hash, the FREE read and the dense-key tests,
  whose sizes under it (``dv/tb/coverage.mk``) were chosen but not tried.
- ``top_wash_s5``, ``top_place_orders``, ``top_fill_index_all`` and ``top_fill_positions_all`` are left out of
  ``make coverage``, because they need the full-size tables and run for minutes in the simulator of ``make
  test``, far longer under coverage. ``top_wash_set_full_256`` is left out too, because it is
  ``top_wash_set_full`` at the layout sizes.
- The unit testbench of ``sur_wsh`` cannot be built under Verilator 5.052, which stops with an internal error
  at the ``typedef`` of ``word_t`` inside a task of ``tb_sur_wsh.sv``. The benches of ``sur_tbl`` and ``sur_thr``
  were built and passed a run each, and no unit bench other than ``mem_crc`` and ``mem_ecc`` is in the coverage.
- ``make formal`` proves five of its seven properties in full (SECDED, the report queue, the free list, the
  allocator and the drain of the event queue). The table read is proved only to depth 14 and the verdict at c24
  to depth 27 (test plan, section Property proofs), because PDR did not decide them within 15 and 20 minutes.
  Egress order under backpressure, the bound of a gate cancel after its order's c24, one alarm per event that is
  not applied, and the depth of the report queues against the launch stall have no proof and are checked in
  simulation only.
- Layout (``make pnr``) and the equivalence proofs of routed netlists cover only the blocks of the README's layout
  table (section Layout below). Gate-level simulation (``make gate-sim``) and the equivalence proofs of synthesized
  netlists (``make eq-synth``, ``make eq-one``) run outside CI, and what they gave is in the sections Gate-level
  simulation and Equivalence of synthesized netlists below.
- slang's checks for open ports are off in ``make lint``, because a ``sur_tbl`` with ``SCRUB_ALONE`` leaves seven
  of its ports open and slang cannot waive a port by name. Verilator still flags a missing pin on every RTL instance
  except those seven ports of ``sur_tbl``, but an open input of a testbench instance is no longer flagged.
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- An earlier form of ``top_long``, which read every position back through the control port, timed out at 3,600 s
  in a ``make test JOBS=4`` on a loaded machine, after the simulator printed a note that it was starting anew
  without its tuning (tools README, section Run times). Its traffic had passed with no stall. ``top_long`` and
  ``top_evt_random`` now compare exposures and positions through the read-back of the table memories, and
  ``top_long_hot`` keeps the read through the control port.

Coverage
--------

``make test`` prints the hits of every cover bin at the end of each run (test plan, section Cover points).
Over one run of each test named in the test plan's table of cover points, every bin was hit except one.

- ``cg_stall.cp_unit.arith``. ``sur_arith`` keeps its SYMBOL and reference words in record tables, which have no
  write buffer (design, section Tables and macros), so only its ECC report queue can raise the stall request. A
  SYMBOL read or scrub read gives at most one finding, and the queue sends one report a cycle, so operation findings
  gather only behind the few scrub findings that ``scrub_hold`` lets in, and the queue is not expected to reach its
  mark of six. ``top_cover_arith`` drives both parts of eight SYMBOL words bad under 512 orders back to back and
  table reads between them, and it reached the mark only while ``sur_arith`` reported such a word twice.

``top_cover_wash`` now meets ``WASH_SET_FULL`` under each of the four policy values, on a buy and on a sell. At
64 wash sets its eight set-full keys fell on groups shared with other keys, and the policy written last for the
group was the one every such order saw, which was value 3. The test now writes the policy just before each of
those orders.

The write buffers of POSITION, INDEX, the pending word, EXECID and BUCKET reach their mark in ``top_cover_wbuf``,
which reads the stall request of each table and plants no memory error. LOCK and WASH_LOC have not been seen at
their mark. LOCK is written only when an account is locked or unlocked, and no test writes 17 LOCK words of one
bank in flight. WASH_LOC is written by an order that takes a wash slot, at P11 in the odd cycles of a stream two
cycles apart, and read at P0 by an event that closes an order or clears a mark. Events between such orders read
in the odd cycles too, so the even cycles leave the bank free to drain, and the buffer cannot grow faster than it
drains. A retire command writes WASH_LOC in an even cycle and would take a drain, which we have not tried. The
``sur_map`` bin of ``cg_stall`` was hit only by its ECC report queue (``top_ecc_stall``).

Weaknesses
----------

- Both table hashes are linear over GF(2), so two keys that differ by a vector on which both hashes are zero share
  both sets. For the 26-bit wash key at full size every key has seven such partners (``top_wash_tag_double`` uses
  four of them), and keys chosen that way fill one pair of sets at any load. Dense keys do not meet this in the
  sets that ``scripts/hash_windows`` and the ``top_fill_*`` tests place.
- The bank rule of the hash matrices (design, section Hashed tables and banks) covers 16 consecutive values of a
  field. Keys that step by a power of two, such as client order IDs that count from bit 4 up, are not covered, and
  no test sends them under traffic.
- The full-size positions were filled at the top level with 32,768 pairs (``top_fill_positions_all``), half their
  nominal 64K. The 65,536 dense pairs at full size were placed in the position unit alone (``exp_dense_account``,
  ``exp_dense_symbol``), and by the model of ``scripts/hash_windows`` for 4,096 accounts by 16 symbols and 1,024 by
  64.
- The slot watch of the long tests (``sur_tb_tests_long.svh``), which ``top_dense_traffic`` also uses, replays the
  launch rule without the write-buffer stall, so a run that stalls reports slot errors beside its stall count.
- The LOCK view of ``sur_map`` reports a lock word's error as the operation sees the word after every write ahead
  of it, so a word that a lock write one slot ahead replaces reports nothing. The specification counts an error in
  a word that a write ahead replaces before the decision (section Words an operation uses), as the wash store now
  does. Found by reading ``sur_map``, not by a test, and not changed.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- While the free list of ``sur_wot`` reports a run of double-bit entries, one a cycle, its FIFO is served ahead of
  the other report sources, so their reports wait and order ingress stays stalled until the run ends. The run is
  bounded by the length of the list. ``eccmerge_all_sources`` covers it at unit level only.
- A scrub walk can stop under full load, and the specification says so (section Scrub). A key that every operation
  writes holds its bank of a ``sur_tbl`` in every cycle, a REF_PRICE in every event slot holds the reference words
  of SYMBOL, and a free list that stores or reads ahead a token in every cycle leaves its walk no cycle. No pass
  ends while that lasts. A full pass at rest takes about 49,200 cycles at full size, set by the 16,384 words of
  ACCOUNT and SYMBOL, so the scrub tests spend most of their time waiting for passes.
- The notice queue passes fewer notices than the report queues send. In ``top_ecc_stall`` the reject stream was
  always ready and carried no verdict, yet 492 of the 1,536 single-bit notices were dropped and counted in
  ``NOTICE_DROPS``, about one notice leaving every two cycles of the burst. The specification allows the drop but
  does not give the rate, and the model does not predict which notices are lost.
- A retired handle stays out of the allocator until reset (as specified), so every retire of an order still held
  costs one handle.
- The outside review of the wash store tables and the throttles (design review) did not read the set hash
  that places the wash keys (``sur_hash``), or ``sur_lap_join``, nor ``sur_csr``, whose ``THR_INTERVAL`` write pulse
  ``sur_thr`` relies on.
- The eight tag tables of each wash sub-table join their scrub walks, which puts the AND of their ready flags
  between the read lookup of every tag table and its bank grant. ``make synth SYNTH_RUNS=sur_wsh`` at 680d40f meets
  the clock on the estimate of the layout with +25 ps, against +13 ps for the RTL of d0bf4e7 run on the same day.
  Timed as written, its worst slack is -290 ps against -445 ps, but its total negative slack is -345,303 ps against
  -171,006 ps, so more endpoints miss before repair. Which endpoints they are has not been sorted out, and
  ``sur_wsh`` has not been laid out with the joined walk.
- The two payload halves of a wash sub-table walk in step because they see the same reads, writes and write-backs,
  and not through a join. Only the assertions of ``sur_wsh_pay_chk`` check this, in simulation.
- The reference model reads the WASH_LOC word of a retire, and the payload word it names, only while the handle
  holds a wash slot. The specification has an ORDER write use the handle's WASH_LOC word as a close does, and a
  handle that is free when it is retired keeps a stale WASH_LOC word (or a zero one that names way 0 of set 0),
  but it does not say whether that word is read. No test plants an error there.
- A WASH command or a retire is placed in launch order only when it falls between two packets of a train and
  the test has measured the cycles from its ``TBL_CMD`` write to its launch (``top_wash_cmd_overtaken``). Other
  tests send table commands while the gate is quiet, and the model then takes them as never overtaken.
- A double-bit error in the payload word of a retire under a write ahead is not tested. Every order or event
  that writes the word of a live slot reads it first and stops on the error, so only a WASH write or another
  retire could replace it, and a second table command is taken only once the first has committed and cleared
  ``BUSY``.
- The walks that rewrite old token buckets take an account only through an idle bank of BUCKET, as the scrub does
  (specification, section Token buckets). An account bucket stays old for 2^30 refills before its mark could wrap,
  at least 3.4 s, and only orders in every slot on accounts of one bank, each writing BUCKET, could hold that bank
  for so long. The unit tests set the refill counter instead of waiting, and no test holds a bank busy.
- ``top_thr_wrap`` reaches old marks by depositing the refill counter from the testbench, and the checker's
  assertion that the counter moves by one at most is killed across each deposit. The reference model makes the
  rewrites of old buckets only at such a deposit, because while the counter counts they change nothing that an
  operation sees. It takes an old account bucket as rewritten once 4 x ``ACCOUNTS`` cycles have passed since the
  deposit that made it old, and reports an error for one that turned old without a deposit. No test runs the walk
  of BUCKET under load, meets a write-buffer entry or an ECC error with it, or checks that it stays off the ports.
- ``thr_old_marks`` runs without the cross-check against the throttle class of the reference model. The class
  reads old marks as full, but the unit bench of ``sur_thr`` does not tell it of its deposits of the refill
  counter, which only ``top_thr_wrap`` does.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- ``top_locate_ecc`` places its flips by the layout of a 317-bit position way (valid bit, 28-bit key, then the
  record), and checks only that they are corrected or detected. It cannot see from the ports that a flip landed in
  the locate or open short rather than in a neighbouring field.
- The assertions of ``sur_rec_ram`` start at the first falling edge of its reset. The unit testbenches of
  ``sur_map``, ``sur_arith`` and ``sur_rec_ram`` hold the reset low from time zero, so those assertions run only in
  the top-level tests. Starting them at the first clock edge in reset instead makes ``map_scrub`` fail on ``a_lap``,
  because that test forces the lap outputs of the tables.
- ``sur_wot.v`` keeps 625 lines after its split into stage modules, nearly all of them the named port connections
  of those modules. The other large files (``sur_vdt.v``, ``sur_wsh.v``, ``sur_map.v`` and ``sur_exp_pos.v``) keep
  between 371 and 441 lines of logic when comments, blank lines, port lists and declarations are left out, so they
  were not split.
- The simulator restarted some long top-level runs once after an internal fault and finished them, on a loaded
  machine. The runs passed, and no cause is known. A run of ``top_long`` printed the same note at about cycle
  127,000, went on with the same results as a run without it, and took 1.9 times the processor time.
- The request cycle of ``sur_tbl`` was rebuilt for timing with its ports unchanged (design, section The banked table, sur_tbl).
  Its identity with the RTL before that change was checked only in a bounded way: a bounded model check of both at
  16 words, 2 data bits and 8 buffer entries found no difference through 10 cycles with the scrub joined and 11
  alone, and random co-simulation of both at 64 and 256 words found none in 1.4 M cycles. Neither reached the
  stall at full buffer depth often. The new buffer picks its occupancy on the premise that no more entries leave
  than it holds, which the checker of ``sur_tbl`` implies (the count equals the valid entries, and each offer is a
  valid entry of its own bank) but no assertion states on its own. The changes of ``sur_thr`` were proved equal to
  the RTL before them by k-induction, those of ``sur_wot``, ``sur_wsh`` and ``sur_exp`` were checked by their
  unit and top-level tests and the regression only.
- The launch of ``sur_wot`` picks the index read set by bits 4, 1 and 0 of the operation code. The checker of
  ``sur_wot`` stops the simulation if the codes stop parting that way, and synthesis would not notice.
- The write-buffer tests ``top_wbuf_coalesce`` and ``top_wbuf_banks`` see only the stall request of each table.
  They are built to land a coalescing write in the cycle its entry drains and to drain several banks in one cycle,
  but nothing at the ports shows that either happened. INDEX reached its mark only twice in them.
- The scoreboard of the top-level testbench puts a table command ahead of the events taken after its ``TBL_CMD``
  write, while the gate launches queued events first, which the specification allows within the stamp bounds. The
  write-buffer tests therefore read back only words that orders alone change, and the memory read-back of ORDER
  leaves out the state and link of a record with a pending word.
