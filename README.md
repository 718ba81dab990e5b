# Surin-PTR

Surin-PTR is an inline pre-trade risk gate for equity order flow, written in Verilog-2005 for the ASAP7 PDK at
320 MHz. It sits between 16 order-entry sessions and the exchange-facing engines. Each 64-byte order descriptor is
checked for integrity, against its account's limits, locks and kill switches, against the symbol's reference price
and against the account's working orders, and is forwarded only when every check passes. Anything else gets one
reject with one reason code. Every verdict leaves exactly 24 cycles after the last beat of its descriptor.

```
                +----------------------------------------------------------------------+
 order ingress  |  sur_ing ----> sur_evt: slot arbiter, event queue, launch at P0      |
 256-bit ------>|  sanitizer       ^   |                                               |
 event ingress  |                  |   |                                               |
 256-bit ------>|------------------+   |                                               |
 (drop copy,    |     +------------+---+----+----------+----------+---------+--------+ |
  prices)       |     v            v        v          v          v         v        | |
                |  sur_map     sur_arith  sur_wot    sur_exp    sur_wsh   sur_thr    | |
                |  accounts,   symbols,   index,     exposure,  wash      buckets,   | |
                |  limits,     notional,  order      positions, store,    repeat     | |
                |  groups,     collars,   records,   decision   16-slot   window,    | |
                |  locks       reference  handles,   loop       compare   kills      | |
                |              prices     event checks                               | |
                |     |            |        |          |          |         |        | |
                |     +------------+--------+----+-----+----------+---------+        | |
                |                                v                                   | |
                |   sur_vdt: merge at P10, align to c24, gate cancels -------------------> egress 256-bit
                |                                                                    | ----> rejects, alarms, notices 128-bit
 AXI4-Lite <--->|  sur_csr: registers, table commands, counters, irq  ---------------+ |
                +----------------------------------------------------------------------+
```

## Features

- Two-beat descriptors (new, cancel, replace) with CRC-32, per-session sequence numbers and field checks, one reason
  code per reject by a fixed priority, and one verdict per packet however it is framed.
- Account, limit, group and symbol records loaded by indirect table commands, with limit updates that fall between
  two orders.
- Reference-price collars by cross-multiplication, stale and missing references, and the full 96-bit notional,
  rejected when it does not fit the accumulators.
- Working orders indexed by session and client order ID with two-choice hashing, tokens with generations, duplicate,
  unknown and closing orders, and table-full rejects.
- Exposure, credit, working-order count and position per account and account-symbol, reserved on accept, with the
  same key allowed in every cycle.
- Wash-trade matching against up to 16 opposing working prices per group and symbol in one cycle, in a store of
  2 x 4,096 sets x 8 ways placed by two-choice hashing, with the policies reject-new, cancel-resting and both,
  cancel-pending marks, and gate cancels that leave egress only after the verdict of the order that caused them.
- Drop-copy events applied through the same pipeline as orders: acks, partial, full and excess fills, cancel acks,
  replace acks and rejects as two operations, cancel rejects for client and gate cancels, exchange rejects,
  unsolicited cancels and reference prices. Every report is checked against its order record (token and generation,
  session, client order ID, leaves, execution ID in the record and in a 2,048 x 4 filter, order state), and one that
  fails raises an alarm and changes nothing. Closed orders release exactly their reservation and return their
  handle with a new generation.
- Session and account token buckets, a repeated-order window and kill switches at global, session and account level.
- SECDED on every table word and free-list entry. A double-bit error rejects the order and locks its account until
  software clears it, and a table write restores or retires each kind of word (exposure, position, order handle,
  index way, wash way, bucket, execution-ID set) without a reset.
- A background scrub (`CTRL.SCRUB_EN`) in which every table walks its own addresses through idle banks and cycles,
  writes corrected words back and never holds an order or an event. One report queue per unit counts every
  finding exactly, with the first captured in `ERR_INFO`.
- Counters per reason code and per alarm code, scrub passes, and the interrupt.
- Serial semantics: the result equals executing the operations one at a time in launch order, and every verdict
  carries the state stamp that lets a model replay it.

`doc/known_issues.rst` lists what is missing, failing or not yet measured.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Ingress stalls while both outputs are ready | none | 0 in 201,220 cycles with a beat offered, 100,635 descriptors, with 60,671 drop-copy beats taken in the same run | `make test TESTS=top_long` |
| Same, every order on one account and symbol | none | 0 in 200,000 cycles with a beat offered, 100,000 orders, cancels and replaces on one account and symbol from 16 sessions, buys below sells, with an event operation in each of the 99,999 free slots; 80,900 accepted, 12,087 `WASH_SIDE_FULL`, every verdict at c24 | `make test TESTS=top_long_hot` |
| Same, events in every other slot | none | 0 stalls in `top_long_hot`, where 99,999 of 99,999 free slots carried an event operation (98,940 drop-copy beats in 200,033 cycles) and no operation waited in a free slot without launching; with spread, corrupted keys measured in part: 0 stalls over 20,000 packets with an event in all 19,998 free slots, the 100,000-packet run not made; `top_evt_watermark` fills the 32-beat mark and stops ingress as specified | `make test TESTS="top_long_hot top_long_events top_evt_watermark"` |
| Verdict latency after the last beat | exactly 24 cycles | 24 minimum, 24 maximum over 100,635 verdicts, and over 100,000 with an event in every free slot | `make test TESTS="top_long top_long_hot"` |
| 100,000 descriptors, 5% corrupted | no faulty descriptor forwarded, every reason as the model's, exposures exact | passed: 100,635 verdicts (69,664 rejects), 13,926 alarms and 360 gate cancels as the model's, under a noisy drop copy (13,894 garbage, repeated, stale or unknown reports among 60,671); exposure of every account and 17,113 positions read back exact | `make test TESTS=top_long` |
| Single-bit and double-bit SRAM errors | every single corrected, every double detected | every bit of one word of each table that a table command reads corrected, 32 double-bit errors per word detected; index, wash key and bucket words through orders | `make test TESTS=top_ecc`, and the units' `*_ecc` tests |
| Background scrub under traffic | never stalls an order or an event | 0 stalls in 1,600 offered cycles of 800 back-to-back orders with the drop copy answering and every table walking, singles planted under traffic found and written back, every verdict at c24; with an event in every free slot measured in part: 0 stalls over 2,000 orders and all 17 planted singles found, written back and counted, but no pass ended during the traffic and the 100,000-order run was not made | `make test TESTS="top_scrub_traffic top_long_scrub"` |
| Scrub of every table | every single corrected, no double written back | a single in a word of every table found once and gone on the next pass, two doubles found on every pass; counters, `ERR_INFO` and the interrupt as the model's | `make test TESTS=top_scrub_tables` |
| Several errors in one operation | every finding counted | 13 in one order, 4 in one cancel, 6 in one fill, all counted, none dropped | `make test TESTS=top_ecc_multi` |
| ECC reports past their mark | ingress stalls, every finding counted | 512 orders back to back with three singles each: ingress stalled in 935 of 1,959 offered cycles, all 1,536 findings counted, 492 notices dropped and counted in `NOTICE_DROPS` | `make test TESTS=top_ecc_stall` |
| Recovery from a double-bit error without a reset | | every kind of word restored or retired by a table write, and the next order on the account checked as usual | `make test TESTS=top_dbe_recovery` |
| Unit properties proved at reduced sizes | | seven properties proved: five in full (SECDED, report queue, free list, allocator, event-queue drain), the table read bounded to depth 14 and the verdict at c24 bounded to depth 27; 69 s for the whole run on eight cores | `make formal FORMAL_JOBS=7` |
| Working orders on distinct group and symbol pairs | 32K working orders | 32,768 at full size on 32,768 pairs, none refused | `make test TESTS=top_wash_s5` |
| Control-port responses | within `SUR_AXIL_WAIT` (16) cycles | longest wait seen with the master ready 3 cycles for a write and 2 for a read; table-register writes while a command is busy answered at once, `SLVERR` as specified | `make test TESTS="top_axil csr_directed"` |
| Init sweep after reset | | 8,196 cycles at full size | `make test TESTS=top_sanitizer` (log) |
| Write-buffer floor, bank-aligned stream of distinct keys | | 0.4998 operations per cycle | `make test TESTS=tbl_aligned` |
| Line and branch coverage of the RTL under every top-level test | 90% each | not measured by the target, which has not run to the end and is not in CI; two runs (`top_sanitizer`, `top_reasons`) with the unit tests `mem_crc` and `mem_ecc` gave 85.7% of lines and 77.8% of branches (known issues, section Checks not run) | `make coverage` |
| Clock at the slow corner, synthesis estimate of the layout | 3,125 ps | met with +118 ps at full size (3.70 M cells, 702,322 registers, 14.2 mm2) on the throttle change alone, at commit 96f2a28; latest paths into the position unit of `sur_exp` at P10, none in `sur_thr`; the run ended short of its endpoint reports, so no unbuffered figures; not repeated on the merged RTL, and the unit runs are listed in `doc/known_issues.rst`; before the throttle checks were split over P8 and P9 it missed by 97 ps; layout not run | `make synth-one RUN=full:sur_top` |

## Documents

- `doc/interface.rst`: the specification, everything seen at the ports and registers.
- `doc/design.rst`: the microarchitecture, the slot pipeline and the tables.
- `doc/design_review.rst`: the review findings on the plan and the tests that cover them.
- `doc/test_plan.rst`: the top-level testbench and its tests.
- `doc/model.rst`: the protocol and pipeline models (`make model`, which needs the Debian package `rumur`).
- `doc/known_issues.rst`: what is missing, failing or not yet measured.
- `sw/sur_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, run by CI, is:

```
make lint test elab
```

`make lint` checks that every RTL file is as the formatter leaves it under `lint/verible_format.flags`, and runs
Verilator -Wall and slang on the full-size build and on the reduced-size layout build (`syn/layout_params.f`), and
slang on every testbench. `make test` runs every unit and top-level test in the simulator on fixed seeds with
assertions on and ends with one line `N passed, N failed`. Tests named as failing in `doc/known_issues.rst` still
run but do not fail it. `make elab` checks the whole design for latches, combinational loops and undriven or
multiply driven nets.

After these, CI runs three more targets. `make formal` proves properties of single units with SymbiYosys at reduced
sizes and prints one line per proof (test plan, section Property proofs). `make mutants` applies the deliberate test
bugs of `dv/mutants.tsv`, each to a copy of the RTL, and runs the test that must catch it, and `make mutants-eqy`
runs the equivalence proofs of the rows that no test can kill.

`make coverage` runs every top-level test under Verilator with line, branch and cover-point coverage, one build
per parameter set, and fails below 90% line or branch coverage (test plan, section Coverage). It is not in CI yet,
because the coverage build of the gate compiles and runs too slowly for the suite to end in time
(`doc/known_issues.rst`, section Checks not run). `make synth`, `make synth-one` and `make model` also run outside
CI. `make help` lists the targets, and build output goes under `build/`. CI (`.ci/run`) installs the Debian
packages it needs and expects the simulator, synthesis, proof and lint tools of `tools/README.rst` on the machine.
