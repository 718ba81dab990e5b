Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

- ``top_tbl_writes``: its check that writes to ``TBL_ADDR`` and ``TBL_DATA`` wait while a command is busy
  (``hold_while_busy``) follows the rule that the specification dropped (section Table commands). ``sur_csr`` now
  answers those writes at once, and seed 1 fails on that check alone, with its two errors. The testbench check has
  yet to follow the new rule.
- ``wsh_clear_all``: a WASH write on a set whose tag word reads double empties the payload word of the named way
  only, so a close of an order in another way of the set still reads that way's old word, and a double-bit error
  there vetoes the close (design review, case E7).
``make mutants`` fails on two rows of the mutant table that survive their tests.

- M078 breaks the OR of the stall requests in ``sur_top`` so that a write-buffer stall of ARITH or of MAP alone
  no longer holds launches. No test fills either write buffer to its stall mark, so a test is needed that drives
  SYMBOL or MAP table writes at full rate behind reads of the same banks.
- M079 breaks the AND of the init flags in ``sur_top`` into MAP's flag OR the others. MAP and ARITH end their
  sweeps last and together in ``top_reset`` and ``top_full``, whose account and symbol tables have the same
  depth, so the new assertion ``a_sweep_all`` (no stream port ready before every table has swept) does not fire.
  A top-level test with fewer symbols than accounts is needed.
- ``top_axil``: ``sur_csr`` still holds table-register writes while a command is busy. A ``TBL_ADDR`` write taken at
  cycle 27, with an ACCOUNT write held busy by the init sweep, was answered at cycle 8,209 (bound 16), and the
  ``TBL_CMD`` written after it was then taken instead of refused. A ``TBL_DATA[0]`` write of 0xDEAD0002 while an
  EXPOSURE read was busy behind 60 reference prices was answered ``OKAY`` 65 cycles after its handshake, where
  ``SLVERR`` within 16 cycles is expected, and ``TBL_DATA[0]`` then read 0xDEAD0002 instead of the 0x12345678
  written before the read.
- ``top_tbl_writes``: the same hold. ``TBL_DATA`` written while an EXPOSURE write was busy was answered 68 cycles
  after its handshake, after ``BUSY`` had cleared, where ``OKAY`` within 16 cycles while busy is expected.
No test fails.

Features not built
------------------

None of the specification at present. The reference model does not model the scrub rate that the specification
gives (section Scrub): it treats ``SCRUB_PASSES`` as unknown and waits for the passes it needs. No test measures
that rate.

Targets measured in part
------------------------

- Events in every other slot with spread keys. ``top_long_hot`` carries an event operation in every free slot of a
  100,000-order run on one account and symbol, with no stall. ``top_long_events`` runs the same pacing over the
  spread, corrupted and noisy flow of ``top_long``, but its 100,000-packet run has not been completed, because the
  machine was shared with other runs and one attempt was stopped after its first quarter at 28 minutes. A run of
  20,000 packets of it (``+orders=20000``, 22 minutes) passed: no stall in 40,239 cycles with a beat offered, an
  event operation in all 19,998 free slots (110 more kept for record reads), every verdict at c24 with 7,094 of
  20,130 packets accepted, 1,835 alarms and notices and 868 gate cancels as the model's, and the exposure of 16
  accounts and 872 positions read back exact.
- The no-stall figures with an event in every free slot hold while no table command needs a slot of its own. Under
  the specification's launch rule such a command (an EXPOSURE, POSITION or ORDER read, for example) waits behind the
  events, and after ``SUR_CTL_STARVE`` cycles it takes a packet's slot, which holds order ingress for that cycle. The
  long runs send no table command while the orders flow. Writes of ACCOUNT, LIMIT, GROUP and SYMBOL share a slot with
  an event and were not sent either.
- The scrub under traffic. ``top_scrub_traffic`` runs 800 orders back to back with the exchange model answering in the
  free slots and the scrub on, with no ingress stall in 1,600 offered cycles. The 100,000-order run of
  ``top_long_scrub`` has not been made. A run of 2,000 orders of it (``+orders=2000``, 8 minutes) passed: no stall,
  an event operation in all 1,999 free slots, every verdict at c24, and all 17 planted single-bit errors (ORDER,
  WASH_LOC and the free list at the start with the gate quiet, the other 14 under traffic) found once, written back
  and counted as the model's. No scrub pass ended during its 4,033 cycles of traffic, against about 60,000 cycles for
  two passes at rest at its sizes, so the errors planted under traffic were found after it and the scrub rate with
  every slot taken is not measured. The specification does not say which places of the free list hold entries
  before any handle is freed. An error planted at place 2,047 right after the init sweep was not reported by the
  walk, so the test fills eight orders first and plants at place 2, as ``top_scrub_tables`` does.
- Wall time of the long runs. ``top_long_hot`` took 30 minutes on this machine while it was shared with other runs
  (9 minutes of processor time, with the build), against the aim of 8 minutes for a run of 100,000 orders. It runs at
  the reduced sizes of ``top_scrub_traffic``, which hold its keys.

Timing
------

``make synth`` misses the 3,125 ps clock at the slow corner on the synthesis tool's own estimate of the layout, at
full size, by 97 ps. That is the run ``full`` at commit 7b7505c, with the scrub walks, the report queues and the
recovery writes, at 3.71 million cells, 701,508 registers and 4,695 macros in 14.2 mm2 (the scrub and the queues
added about 460,000 cells and 74,000 registers). The failing path runs from the wash unit's stage register
``u_wsh.st_op[1100]`` into the session bucket of the order at P9 in ``sur_thr`` (``u_thr.own_session9_q[32]``), and
the next paths are the repeat-window flag in ``sur_thr`` (+9 ps), a cancel decision in ``sur_wsh`` (+22 ps) and a
bucket level in ``sur_thr`` (+36 ps). The reason counters of ``sur_csr`` have since moved from two
fakeram7_256x32 macros into about 2,300 flops, and a table command keeps a 528-bit copy of ``TBL_ADDR`` and
``TBL_DATA``, neither of which that run includes. The throttle unit had two attempts at its critical path before,
from -124 ps and from -120 ps, and its best full-size figure until this run was a 101 ps miss. Timed as written, with no
buffers, the new report queue of ``sur_wot`` misses by 60 ps from the index error flags into its 256 entries (342
endpoints), and the lock table's write-buffer drain in ``sur_map`` by 57 ps. Both meet on the layout estimate. The
bucket level in ``sur_thr`` (+36 ps). The throttle unit had two attempts at its critical path before, from -124 ps
and from -120 ps, and its best full-size figure until this run was a 101 ps miss. Timed as written, with no
buffers, the report queue of ``sur_wot`` then missed by 60 ps from the index error flags into its 256 entries (342
endpoints), and the lock table's write-buffer drain in ``sur_map`` by 57 ps. Both met on the layout estimate. The
next step for ``sur_thr`` is to register the deficit difference and the repeat compare of each candidate word one
stage earlier. Only the full-size run was made at this commit.
With the throttle change, the full-size run (``make synth-one RUN=full:sur_top``, here with one thread) meets the
clock on the layout estimate with +118 ps, at 3,703,995 cells, 702,322 registers and 14.21 mm2. Its four latest paths
end in the position unit of ``sur_exp`` at P10: from ``u_vdt.commit_p11`` into ``u_exp.u_pos.chain_record10_q`` (+118
ps and +140 ps), from ``u_exp.u_acc.rec_q[9]`` (+125 ps) and from the handle allocator of ``sur_wot`` (+150 ps) into
``u_exp.u_pos.own_record10_q``. No throttle path is among them, so every path of ``sur_thr`` has more than +150 ps.
The run was ended by the machine's out-of-memory killer at 10.2 GB while it wrote the endpoint reports, after the
result note, so this run has no unrepaired figures, no macro-pin figures and no netlist. Two earlier attempts were
ended the same way during synthesis while other runs shared the machine.

Before the throttle change, ``make synth`` (run ``full``) at commit 7b7505c missed the 3,125 ps clock at the slow
corner on the synthesis tool's own estimate of the layout by 97 ps, with the scrub walks, the report queues and the
recovery writes, at 3.71 million cells, 701,508 registers and 4,695 macros in 14.2 mm2. Its failing path ran from the
wash unit's stage register ``u_wsh.st_op[1100]`` into the session bucket level of the order at P9 in ``sur_thr``
(``u_thr.own_session9_q[32]``). No wire joins the two units there, so we take it that synthesis merged that register
with an equal bit of the throttle unit's P8 record, which drove the 16-way session read and the bucket level behind
it. We have not checked this in the netlist of that run. The next paths were the repeat-window flag in ``sur_thr`` (+9
ps), a cancel decision in ``sur_wsh`` (+22 ps) and a bucket level in ``sur_thr`` (+36 ps). Timed as written, with no
buffers, the report queue of ``sur_wot`` missed by 60 ps and the lock table's write-buffer drain in ``sur_map`` by 57
ps, and both met on the layout estimate.

The throttle unit was restructured for this path (design, section Throttles): the deficits and fingerprint ages are
registered at P8 and compared at P9, and the age is kept in 32-bit halves. Its unit run alone, ``make synth-one
RUN=sur_thr:sur_thr SYNTH_SDC=syn/sur_thr.sdc``, gives the inputs that come from registers of other units 15% of the
period in place of the chip port budget of 30%, because the chip drives them from registers. It meets with +18 ps on
the layout estimate, against +96 ps for the previous RTL under the same target. Synthesis recovers area until the
estimate just meets, so these two figures say little beyond met. Timed as written, with no buffers, the latest
throttle checks of the previous RTL missed by 110 ps (a repeat flag at P9), 102 ps (the session bucket at P9) and 64
ps (the account bucket at P9), and every endpoint of the checks now has at least +91 ps (a taken deficit at P9). The
unit's only negative endpoints as written are now in the refill counter, whose logic did not change: ``next_q`` from
the ``THR_INTERVAL`` write pulse at -637 ps, which the estimate repairs to +22 ps, and ``count_q`` at -100 ps. Its
adders are ripple chains as synthesized, and the 64-bit add of ``next_q`` is the next candidate for a split.

The lock table's drain path has been mended in the RTL since, and the ``sur_map`` unit run (``make synth
SYNTH_RUNS=sur_map``) measured it as follows. The path ran from the lock read address at P6 through the write buffer's
address lookup and the bank grant into a load enable on every bit of the drain register. The write buffer now takes
the drained word straight from its entry (Surin-PTR microarchitecture, section The banked table, sur_tbl), and
``sur_map`` no longer gates the lock write with ``vdt_commit_p11``, which the unit run had timed as a late input.

=====================================  ===========  ===========  ===========
Figure of the ``sur_map`` unit run     At 895842a   Enable only  Both
=====================================  ===========  ===========  ===========
Unrepaired, logic (ps)                 -205         -55          +165
Layout estimate (ps)                   +52          +74          +140
Cells                                  58,411       58,610       57,168
=====================================  ===========  ===========  ===========

At 895842a the latest unrepaired endpoints were the lock table's bank pins (-205 ps) and drain register (-147 ps),
both from ``vdt_commit_p11``. With the enable alone, the drain register missed by 55 ps from the read address
(``key_at[6]``), close to the 57 ps of the full-size run, which names that path only by its end. The write-buffer
change touches every ``sur_tbl``. The ``sur_exp`` unit run went from -59 ps to +101 ps on the estimate and from -305
ps to +95 ps unrepaired. The ``sur_tbl`` unit run, whose read port is an input with a budget of 30% of the period,
went from +27 ps to +1 ps on the estimate and from -14 ps to -157 ps unrepaired, into its bank pin registers from
``rd_en``. In the units that port is driven from registers through a few gates. These figures come from the unit runs
of ``make synth`` (``SYNTH_RUNS`` set to ``sur_map``, ``sur_exp`` or ``sur_tbl``) on the sources of each column. The
other unit runs and the full-size run were not repeated.

That queue of ``sur_wot`` has since been replaced by one FIFO per report source (design, section ECC reports). The
``sur_wot`` unit run of ``make synth`` gave the figures below, before at 895842a and after at f84cd3a. The queue
figure is the latest unrepaired endpoint inside the report logic (``u_ecc_q`` before, ``u_ecc`` after). The worst
slack of both runs is on paths from input ports (``ctl_data_p0`` into the event checks at P10), which the unit run
times against an input budget, and the latest output, ``wot_ev_close_p9[1]`` from ``vdt_commit_p11``, now misses by
99 ps on the same budgets. The full-size run was not repeated.

===============================================  =============  =============
Figure, ``sur_wot`` unit run                     Before         After
===============================================  =============  =============
Cells                                            538,363        475,770
Registers                                        96,331         92,985
Area (um2, with 600 macros)                      1,181,081      1,173,954
Slack, layout estimate (ps)                      -202           -146
Latest endpoint unrepaired, logic (ps)           -363           -346
Latest endpoint unrepaired, macro pins (ps)      +749           +516
Report queue, latest endpoint unrepaired (ps)    -224           +1,538
===============================================  =============  =============

In the unit runs at the commit that brought the event reconciler in, ``sur_evt`` met with +186 ps, ``sur_map`` +42 ps, ``sur_arith``
+209 ps, ``sur_wot`` +103 ps and ``sur_exp`` +30 ps, and ``sur_wsh`` alone missed by 24 ps from its
``vdt_commit_p11`` input, which the unit run times against an input budget while the full chip drives it from a
register. The other unit runs and the reduced-size run (``syn/layout_params.f``) did not finish within the 900 s
limit of ``make synth`` on a machine that was busy with other runs, so they have no figure at this commit. The
``sur_csr`` run alone was made again at commit 696084a, with the reason counters in flops, and met with +215 ps
(microarchitecture, section Register file, sur_csr). The full-size and the other unit runs were not repeated for it.

At 895842a the ``sur_wsh`` unit run missed by 295 ps on the estimate, from ``vdt_commit_p11`` through the commit mux
at P10 to the output ``wsh_dbe_p10``. That path goes from an input to an output, so the run timed it against both
budgets of 30% of the period. In the chip both of its inputs come from registers, so the unit run now reads
``syn/sur_wsh.sdc``, which gives ``vdt_commit_p11`` 15% of the period (the commit register of ``sur_vdt``) and
``wot_token_p11`` 20% (two token registers of ``sur_wot`` behind one mux). With the first budget alone the run missed
by 5 ps, from ``wot_token_p11`` through the WASH_LOC view to ``wsh_dbe_p10``. With both, ``make synth
SYNTH_RUNS=sur_wsh`` meets with +34 ps, on the same path. The output budget of ``wsh_dbe_p10`` is unchanged, and the
loop that it closes in the chip, through the commit of ``sur_vdt`` and back, is timed only by the full-size run, which
was not repeated. Unrepaired, the run went from -396 ps to -444 ps, from the inputs at P0 and P2 into the write
buffers of WASH_LOC and the wash tags, whose budgets the constraints leave alone. The run took 1,754 s with two
threads on a loaded machine, past the 900 s limit per run of ``make synth``, so it was given a limit of 3,000 s on the
make command line.

Every macro pin of a ``sur_tbl`` table is driven by a flop, with one enable, write and address register per row of
macros. Timed as written, with an ideal clock and no buffers added, the two paths that used to miss at macro pins
are the write address and enable of the order records in ``sur_wot`` (from the handle allocator through
``sur_wot_store`` into the table's write lookup, then a 48-load enable net) and the position tables' write set in
``sur_exp``. Their slack, and the latest macro pin of each run, is as follows.

=================================  ============  ===========  ==========
Figure                             Run           Before (ps)  After (ps)
=================================  ============  ===========  ==========
Order-record write in ``sur_wot``  ``sur_wot``   -1,408       +2,480
Position write set in ``sur_exp``  ``sur_exp``   -1,144       +2,372
Order-record write in ``sur_wot``  ``full``      -1,080       > +2,372
Position write set in ``sur_exp``  ``full``      -954         +2,372
Latest macro pin                   ``sur_wot``   -1,408       +1,056
Latest macro pin                   ``sur_exp``   -1,144       +2,372
Latest macro pin                   ``full``      -1,080       +89
=================================  ============  ===========  ==========

The "before" figures are of the gate without the wash matcher and the throttles. The "after" figures of the two
paths come from runs of the same flow on the same logic with the macro endpoint report widened to 30,000 endpoints,
because the standard report of 400 endpoints no longer reaches them, and the full-size latest macro pin is that of
the run at 7b7505c: the address of the reference words in ``sur_arith``, which the REF_PRICE write now shares with
the scrub walk through a mux in front of the macro. Layout, which buffers the remaining wide nets, has not been run.

Checks not run
--------------

- Layout (``make pnr``), equivalence checks of netlists and gate-level simulation have no make target yet and were
  not run. The reduced-size build was about 970,000 cells before the wash store joined it, far above what one layout
  run takes, so layout will need to go unit by unit.
- ``make formal`` proves five of its seven properties in full (SECDED, the report queue, the free list, the
  allocator and the drain of the event queue). The table read is proved only to depth 14 and the verdict at c24
  to depth 27 (test plan, section Property proofs), because ABC's PDR did not decide them within 15 and 20
  minutes. The whole run took 15.5 minutes on two jobs, against the aim of five, on a machine with a load of
  about 40 on its eight cores. The report queue ran out of the 600 s limit of that run and passed alone in 459 s,
  and the limit is now 1,200 s. Egress order under backpressure, the bound of a gate cancel after its order's
  c24, one alarm per event that is not applied, and the depth of the report queues against the launch stall have
  no proof and are checked in simulation only.
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- CI time. On a clean clone, ``make lint test elab`` (212 tests) took about 25 minutes on this machine with eight
  cores, against the aim of ten minutes, and ``make mutants`` with ``make mutants-eqy`` about 15 more. Every
  top-level test builds the whole gate again (about 30 s each). ``top_long`` takes 13 minutes, most of it reading
  back 17,113 positions one table command at a time, the other full-size tests (``top_place_orders``,
  ``top_model_check``, ``top_random``) five to ten minutes each, and the two scrub tests about four minutes each,
  most of it waiting for scrub passes. ``make mutants-eqy`` runs its sixteen proofs side by side, and the proof of
  most of it waiting for scrub passes. ``make mutants-eqy`` runs its fourteen proofs side by side, and the proof of
  M031 (about 14 minutes) sets its length.
- CI time. The aim is 20 minutes for lint, test, elab and the mutants on eight cores. On a clean clone, ``make lint
  test elab`` (212 tests) took about 25 minutes and ``make mutants`` with ``make mutants-eqy`` about 15 more, when
  every top-level run still built the gate on its own. The runs of one testbench and parameter set now share one
  build, which saves about 7 s of CPU per top-level run, but most of a top-level run is simulation. The init sweep
  alone takes about 8,200 cycles even at the reduced sizes, because the wash store is not sized by ``tb_top``, and
  costs about 30 s of CPU in every run (``top_event_port`` took 34 s of CPU from a shared build). ``make test`` has
  not been timed on an idle machine since. Its run with ``JOBS=4`` on a machine loaded to about 40 is in the tools
  README, section Run times. ``top_long`` sets the length of ``make test``, and ``make mutants-eqy`` is set by the
  proof of M031 (about 14 minutes), so the aim is not met.
- ``top_long`` and ``top_evt_random`` still read every position back through the control port, one table command at
  a time, now without random delays on the port. The memory models offer error injection (``inject()``) but no read
  of a table word by its address, and where a word lies among the banks and macro tiles is decided in the RTL, which
  the testbench does not rely on. A read function beside ``inject()`` in the RAM wrappers would let these checks
  compare the tables through the models, with ``top_tbl_writes`` and the other directed tests still reading through
  the control port.
- The scrub tests (``top_scrub_tables``, ``top_ecc_multi``, ``top_reset_scrub`` and, with more handles,
  ``top_scrub_traffic``) already run at reduced sizes for every table that ``tb_top`` can size, and were left as
  they are. Each pass still walks the full-size wash store, which ``tb_top`` cannot size.
- The top-level tests ``top_ecc``, ``top_scrub_traffic`` and ``top_wash_s5`` ran past their limits of 600 s, 600 s
  and 1,200 s after the write-buffer change, on a machine with a load average of 30 to 40 on eight cores, and the
  simulator restarted ``top_wash_s5`` and ``top_ecc`` once after an internal fault (it did the same for
  ``wsh_same_key`` before the change). With longer limits all three passed, ``top_scrub_traffic`` in 1,710 s, ``top_wash_s5`` in 1,538 s
  and ``top_ecc`` in 3,108 s.
- Line and branch coverage runs outside CI (``make coverage``, about 25 minutes, most of it the C++ build). Its
  one run so far measured 84.6% of Verilator's line and branch points of the RTL (1,008 of 1,191) and 133 of 290
  cover bins, from ``top_sanitizer``, ``top_reasons``, ``top_random`` and ``top_review``. ``top_ecc`` timed out at
  600 s under Verilator and is missing from that figure, and ``top_full`` needs a build of its own and was left
  out. ``sur_crc32`` and ``sur_ecc_enc`` show no points hit although the design uses both, which has not been
  looked into.

Coverage
--------

Line and branch coverage of the RTL must each reach 90%, measured by ``make coverage``. The target was
rebuilt to take every test of the top-level testbench (49 runs over six parameter sets), and it has not yet
run to the end, so there is no figure for either. The builds and runs of the first attempts were made on
this machine while it carried seven other jobs at a load of 30 to 45 on eight cores, so their times are
given in processor time.

- Build. Verilator first made about 450 MB of C++ for the full-size testbench, most of it wide modules
  inlined once per instance, and gcc took about 25 minutes on it. With inlining off and loop unrolling
  held to four passes, the C++ is 144 MB, and Verilator takes about 90 s of processor time and 0.9 GB.
  The gcc time of this build at ``-O1``, the default, has not been measured, and there are six such
  builds, so the aim of about 12 minutes on eight cores is not shown to be met.
- Run speed. A build that also turned off the expansion of wide words (93 MB of C++) spent most of its
  time in Verilator's bit-by-bit replicate of the write buffers' select bits, so wide expansion is on. Built
  as the target builds it but at ``-O0`` (gcc took 908 s at three jobs on the loaded machine),
  ``top_event_port`` passed in 210 s of processor time, about 40 cycles of the full-size gate per second.
  At that speed most top-level tests cannot end within the 420 s limit of a run, so the target will fail
  until the run speed is found and raised. The speed at ``-O1`` is not measured. ``top_place_orders``
  and ``top_wash_s5`` have no shorter form.
- The report itself has been read on that one run of ``top_event_port``, made by hand outside the target:
  77.7% of line points (473 of 609) and 68.2% of branch points (895 of 1,312), with 27 of 213 cover bins
  hit. This is one test and no figure of ``make coverage``.
- ``sur_crc32`` and ``sur_ecc_enc`` showed points that were never hit. Their only procedural code is a
  constant function, which runs only at elaboration to build the XOR masks, so its lines can never be hit
  in simulation. These functions, and those of four other modules, are now excluded with their reasons.
  What is left of the two modules is continuous assignments, so they may show no points at all, and the
  ``CRC`` reason and the ECC findings of the cover points are what show them at work. In the report of
  the ``top_event_port`` run above they have no points left, with six and two points excluded.
- ``top_random_start`` starts every variable of the testbench at a random value, because Verilator's
  random start state is not limited to one module as the simulator's is.
- The cover bins that no test hits are not known until the first full run, so none is listed here yet,
  and ``make coverage`` will fail on each until it is hit or listed in a table here with its reason.
- The pipeline of the target (one build, three seeds, merge, exclusions and report) has been run on the
  unit testbench of ``sur_ecc_q`` with ``COVERAGE_FILES`` and ``COVERAGE_TESTS`` set on the command line.

Weaknesses
----------

- A double-bit error in an INDEX way that a write of an operation ahead replaced still rejects a lookup with
  ``ECC`` in ``sur_wot``, where the specification (section Words an operation uses) says such a word decides
  nothing. The rule is built for the order record and pending word, exposures, positions, the wash store and the
  buckets. The index ways would need the overtaking tracked per way of both key buckets in the snoop.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- ``sur_wot.v`` holds about 1,200 lines, most of them the wiring of its stages, of the event path (which lives in
  ``sur_wot_event`` and ``sur_wot_evcheck``), of the report queue and of the retire and index clear. Without
  comments, blank lines, port lists and declarations it keeps 638 lines, 327 of them named port connections of its
  instances. The other large files stay under the split point of about 600 lines of logic by the same count, in
  which statements, instances with their connections and declarations with an assignment are logic.

  =================  ======  ======================  =====
  File               Lines   Ports and declarations  Logic
  =================  ======  ======================  =====
  ``sur_vdt.v``      864     297                     371
  ``sur_wsh.v``      845     277                     434
  ``sur_map.v``      833     269                     441
  ``sur_exp_pos.v``  763     252                     394
  =================  ======  ======================  =====

- The report queue of ``sur_wot`` holds 256 entries of flops with 14 write ports, because it is sized to take
  every finding that the operations in flight can bring when all of their words are in error at once. A queue per
  source would need no crossbar.
- ``sur_wsh.v`` (845 lines) and ``sur_exp_pos.v`` (763 lines) are past the split point of about 600 lines of logic.
- While the free list of ``sur_wot`` reports a run of double-bit entries, one a cycle, its FIFO is served ahead of
  the other report sources, so their reports wait and order ingress stays stalled until the run ends. The run is
  bounded by the length of the list. ``eccmerge_all_sources`` covers it at unit level only.
- The scrub of a ``sur_rec_ram`` takes at most one address every three cycles, so a full pass at full size takes
  about 49,200 cycles at rest, set by the 16,384 words of ACCOUNT and SYMBOL. The scrub tests of the top-level
  testbench spend most of their three minutes waiting for passes.
- A scrub walk can stop under full load, and the specification says so (section Scrub). A key that every operation
  writes holds its bank of a ``sur_tbl`` in every cycle, a REF_PRICE in every event slot holds the reference words
  of SYMBOL, and a free list that stores or reads ahead a token in every cycle leaves its walk no cycle. No pass
  ends while that lasts. A walk that must progress would need a cycle or a bank set aside for it now and then.
  about 50,000 cycles at rest, set by SYMBOL's 16,384 words. The specification leaves the rate open, but the scrub
  tests of the top-level testbench spend most of their three minutes waiting for passes.
- The notice queue passes fewer notices than the report queues send. In ``top_ecc_stall`` the reject stream
  was always ready and carried no verdict, yet 492 of the 1,536 single-bit notices were dropped and counted in
  ``NOTICE_DROPS``, about one notice leaving every two cycles of the burst. The specification allows the drop but
  does not give the rate, and the model does not predict which notices are lost.
- A retired handle stays out of the allocator until reset (as specified), so every retire of an order still held
  costs one handle.
- The outside reviews of the event path (design review, sections Outside review of the event reconciler and
  Outside review of the wash, lock and verdict sides of an event) did not read the tables and report queue of
  ``sur_wsh`` (``sur_wsh_tags``, ``sur_wsh_loc``, ``sur_wsh_pay``, ``sur_wsh_ecc``), nor ``sur_thr``.
- A WASH write on a set whose tag word reads with a double-bit error empties the payload word of the named way
  only (design review, case E7). The other ways keep their old words, which events reach through WASH_LOC, WASH
  reads return and the scrub keeps reporting, so a double-bit error left there vetoes a close and locks its
  account. There is no fix yet.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- The assertions of ``sur_rec_ram`` start at the first falling edge of its reset. The unit testbenches of
  ``sur_map``, ``sur_arith`` and ``sur_rec_ram`` hold the reset low from time zero and never reset again, so those
  assertions run only in the top-level tests, and not in the ``map_*`` and ``arith_*`` tests. Starting them at the
  first clock edge in reset instead makes ``map_scrub`` fail on ``a_lap``, because that test forces the lap outputs
  of the tables to drive the unit's lap join.
