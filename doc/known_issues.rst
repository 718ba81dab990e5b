Known issues
============

This is the one list of what the gate does not do yet, which tests fail and why, which targets are not measured,
and which weaknesses are known. A test named in the first section still runs in ``make test``. It is reported as a
known failure and does not fail the run, and it leaves this list when it passes.

Failing tests
-------------

- ``top_event_port``: the event reconciler is not built, so ``s_evt_tready`` stays low and no event beat is taken.
- ``top_wash_s1``: the resubmission after the resting order closes needs a cancel ack, and the event reconciler is
  not built. The test stops at its first event beat, which is not taken within 2,000 cycles.
- ``top_wash_r3``: the cancel ack one slot ahead of the crossing order needs the event reconciler, which is not
  built. The test stops at its first event beat.
- ``top_wash_r5``: the close of an order whose slot was taken again needs the event reconciler, which is not built.
  The test stops at its first event beat.
- ``top_wash_l4``: the cancel reject with the gate flag that clears a mark needs the event reconciler, which is not
  built. The test stops at its first event beat.

The wash rules that these four tests check after the event are covered in the wash matcher's own unit tests, which
drive its close and mark-clear inputs directly (``wsh_close``, ``wsh_pending``).

Features not built
------------------

- Event reconciler. Event ingress holds ``s_evt_tready`` low, so no ack, fill, cancel ack, replace ack, reject or
  reference-price event is applied. Working orders therefore never close, handles are never recycled, and no event
  alarm is raised (``IRQ_STATUS.ALARM`` is never set). Reference prices are set by SYMBOL table writes only.
- Because no order closes, a wash slot stays taken until reset. The close and mark-clear inputs of ``sur_wsh``
  (``wot_close_p10``, ``wot_unmark_p10``) are tied low at the top, so a cancel-pending mark is never cleared and a
  group and symbol takes at most 16 working orders per side until reset.
- Scrub. ``CTRL.SCRUB_EN`` has no effect. The tables' scrub ports exist and are tested in the table's own unit test,
  but nothing drives them.
- The free list of handles has no check bits.
- ``sur_wot`` forwards index removals by key and bucket, but no operation removes an index entry until events
  close orders, so that path has not run.
- The reference model of the top-level testbench models the reports that the wash tests need (ACK, CANCEL_ACK,
  UNSOL_CANCEL, EXCH_REJECT, CANCEL_REJECT) but not fills, replace acks, reference-price events or the scrub.

Timing
------

``make synth`` misses the 3,125 ps clock at the slow corner on the synthesis tool's own estimate of the layout, at
full size, by 101 ps. The full-size gate, with the wash store and the throttles, has 3.14 million cells, 610,097
registers and 4,378 macros in 14.0 mm2. The failing path runs inside ``sur_thr`` from the pipeline of the order at P8
into the bucket level it registers at P9 (``u_thr.rec_q[8]`` to ``u_thr.merged_level9_q``, 31 endpoints within 119 ps
unrepaired). It is the third form of the throttle unit's critical path. The first full-size run missed by 124 ps from
the ``time_ns`` port into the refill counter, which now takes ``time_ns`` from a register, and the second by 120 ps
in the reason logic at P9, whose subtracts and compares now sit at P7 and P8. After these two attempts the best
figure is the 101 ps miss above. Synthesized alone, ``sur_thr`` meets the clock with +74 ps, so the miss comes from
the wires of the full chip. The next step is to register the deficit difference of each candidate word one stage
earlier. Every other path of the full run has +15 ps or more.

The reduced-size run (``syn/layout_params.f``) stopped at its 900 s time-out in the last ``make synth``, so it has no
figure, and the unit runs of ``sur_wsh``, ``sur_thr``, ``sur_vdt``, ``sur_csr`` and ``sur_tbl`` did not complete in
that run. In earlier unit runs ``sur_wsh`` alone missed by 24 ps from its ``vdt_commit_p11`` input, which the unit run
times against an input budget while the full chip drives it from a register, and ``sur_vdt`` alone met with +219 ps.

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
Latest macro pin                   ``full``      -1,080       +639
=================================  ============  ===========  ==========

The "before" figures are of the gate without the wash matcher and the throttles. The "after" figures of the two
paths come from runs of the same flow on the same logic with the macro endpoint report widened to 30,000 endpoints,
because the standard report of 400 endpoints no longer reaches them, and the full-size latest macro pin is that of
the last full run, with the wash store. Layout, which buffers the remaining wide nets, has not been run.

Checks not run
--------------

- Layout (``make pnr``), equivalence checks of netlists and gate-level simulation have no make target yet and were
  not run. The reduced-size build was about 970,000 cells before the wash store joined it, far above what one layout
  run takes, so layout will need to go unit by unit.
- Formal proofs of the gate's properties are not written. Only the equivalence proofs of mutants run
  (``make mutants-eqy``).
- The Murphi models (``make model``) run outside CI, because they need the Debian package ``rumur``. They model
  neither the wash store nor the throttles.
- CI time. ``.ci/run`` on a clean clone took 32 minutes on this machine with eight cores (lint, test and elab, then
  the mutants and their proofs), against the aim of ten minutes for lint, test and elab. Every top-level test builds the whole gate again (about 30 s each), and the
  full-size tests ``top_place_orders``, ``top_wash_s5``, ``top_long`` and ``top_random`` take five to twelve minutes
  each. ``make mutants-eqy`` adds the proof of M031, which needed about 11 minutes of processor time.
- Line and branch coverage runs outside CI (``make coverage``, about 25 minutes, most of it the C++ build). Its
  one run so far measured 84.6% of Verilator's line and branch points of the RTL (1,008 of 1,191) and 133 of 290
  cover bins, from ``top_sanitizer``, ``top_reasons``, ``top_random`` and ``top_review``. ``top_ecc`` timed out at
  600 s under Verilator and is missing from that figure, and ``top_full`` needs a build of its own and was left
  out. ``sur_crc32`` and ``sur_ecc_enc`` show no points hit although the design uses both, which has not been
  looked into.

Weaknesses
----------

- Each unit reports at most one ECC finding per cycle. ``sur_wot`` reads up to ten words in a cycle, so under
  several simultaneous single-bit errors a single-bit report can be lost and ``ECC_SINGLES`` undercounts. Double-bit
  reports are kept ahead of single-bit ones, and a checker assertion flags a lost double.
- A double-bit error in a word that software cannot rewrite (exposure, positions, index, order records, wash store,
  BUCKET) keeps rejecting every order that uses the word until an operation rewrites it or the gate is reset,
  because no scrub or table write repairs it.
- Six units now report ECC findings to ``sur_csr_ecc`` on six ports, each holding its reports in its own way (see
  the design document, ECC reports). One shared report path would serve all of them.
- Two rows of the mutant table are waived as unobservable, which is the most the requirements allow: M013 and M039
  (the reset value of ``st_taken`` in ``sur_wsh``, rebuilt in the first cycle after reset before any operation can
  launch). A k-induction proof of M039 passed its base case at depth 4 and was stopped undecided after 15 minutes,
  so it is not counted.
- ``sur_wsh.v`` holds about 735 lines of logic, past the split point of about 600. The unit's decision, view,
  match, tag and location parts are already modules of their own.
- The full-size order placement and S5 tests load their 4,096 accounts through table commands at about 12 cycles
  each, which is the floor of one command at a time.
- ``sur_exp`` reports an ECC error on a word that was rewritten while its read was in flight, although the
  operation uses the forwarded value. The count can then exceed the specification's, which counts errors only in
  words an operation uses.
- At reduced table sizes ``sur_exp`` does not know ``SYMBOLS``, so an order whose symbol lies between ``SYMBOLS`` and
  16,383 still reads positions, and a double-bit error found there gives ``ECC`` where the specification says the
  word is not used.
- ``sur_csr`` delays an AXI4-Lite read while its reason-counter queue is backed up, and holds writes to ``TBL_ADDR``
  and ``TBL_DATA`` while a table command waits to launch, up to the length of the init sweep.
