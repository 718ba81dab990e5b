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
  unknown and closing orders, and table-full rejects. The index, the positions and the wash store place keys by
  Toeplitz hashes, so one session's consecutive client order IDs and dense account, group and symbol numbers fill
  them to their nominal sizes, spread over the banks of each table, as random keys do.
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
- Short-sale locates (release 1.1): side code 3 marks a short sale, which must fit between the pair's open short
  and its signed locate (`LOCATE`), and accounts under the long-sale rule sell long only from their net position
  (`LONG_SALE`). Both checks rank directly after `POSITION`. Fills consume the locate, closes and replace acks
  lower the open short, the `LOCATE` table command adds a signed delta atomically between operations, and every
  egress beat of a short sale, gate cancels included, gives side 3.

This is release 1.1 of the gate, and the `VERSION` register reads 1.1 (`0x00010100`). `doc/known_issues.rst` lists
what is missing, failing or not yet measured.

## Measured results

The simulation figures come from `make regress` at commit 182927d, the current RTL, in a clean clone with five
jobs on the eight-core machine while synthesis and layouts shared it: 276 tests of both tiers passed, none failed
and none is listed as failing (38.9 minutes for the whole target), and of the 112 mutants 94 were killed, 16
proved equivalent and 2 waived, with all 19 mutant proofs passed. The long runs (`top_long`, `top_long_hot`,
`top_dense_traffic`) gave the same figures to the cycle as at 0164e81, before the timing changes of the tables and
of the exposure, order, wash and throttle units.
The make target in each row runs that figure alone. Synthesis, layout, gate-level and equivalence figures name
their own commits.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Ingress stalls while both outputs are ready | none | 0 in 201,368 cycles, 100,643 packets with 5% corrupted, 1,992 short sales forwarded, an event operation in every free slot that no table command needed and the scrub on | `make test TESTS=top_long` |
| Same, every order on one account and symbol | none | 0 in 200,032 cycles, 100,000 orders, cancels and replaces on one account and symbol from 16 sessions, buys below sells, 1,671 short sales forwarded and the long-sale rule on for a quarter of the run; 77,116 accepted, 4,168 `WASH_SIDE_FULL`, every verdict at c24 | `make test TESTS=top_long_hot` |
| Same, events in every other slot, with `LOCATE` commands under traffic | none | 0 stalls with 61 `LOCATE` commands under traffic in `top_long` and 64 in `top_long_hot`. While a command is pending the test holds back the drop copy, so that the command takes a free slot and never starves (test plan, section Slot use). Of 100,116 free slots in `top_long`, 99,513 carried an event, 56 a command and 547 were left for a command, and 5 commands launched beside an event or in a slot kept for a record read; of 99,999 in `top_long_hot`, 99,357, 64 and 578, with 2 beside. Away from those holds every free slot carried an event operation. `top_evt_watermark` fills the 32-beat mark and stops ingress as specified | `make test TESTS="top_long top_long_hot top_evt_watermark"` |
| Verdict latency after the last beat | exactly 24 cycles | 24 minimum, 24 maximum over 100,643 verdicts with events in the free slots, and over 100,000 on one account and symbol | `make test TESTS="top_long top_long_hot"` |
| 100,000 descriptors, 5% corrupted | no faulty descriptor forwarded, every reason as the model's, exposures exact | passed: 100,643 verdicts (74,394 rejects), 9,305 alarms and notices and 3,177 gate cancels as the model's, under a noisy drop copy (9,689 garbage, repeated, stale or unknown reports among 98,857 beats); the exposure of all 64 accounts and 13,548 positions, with every locate and open short, equal to the model's, compared through the memory read-back | `make test TESTS=top_long` |
| Single-bit and double-bit SRAM errors | every single corrected, every double detected | every bit of one word of each table that a table command reads corrected, 32 double-bit errors per word detected; index, wash key and bucket words through orders | `make test TESTS=top_ecc`, and the units' `*_ecc` tests |
| Background scrub under traffic | never stalls an order or an event | 0 stalls in `top_long`, 100,000 orders with the scrub on: 2 passes ended in 201,368 cycles of traffic, and all 56 single-bit errors planted under traffic (14 words in each quarter, every table but ORDER, WASH_LOC and the free list, whose 3 went in at rest) were found during it, 72 to 73,614 cycles after they went in, written back and counted as the model's; `top_scrub_traffic`: 0 stalls in 1,600 offered cycles of 800 back-to-back orders | `make test TESTS="top_long top_scrub_traffic"` |
| Scrub of every table | every single corrected, no double written back | a single in a word of every table found once and gone on the next pass, two doubles found on every pass; counters, `ERR_INFO` and the interrupt as the model's | `make test TESTS=top_scrub_tables` |
| Several errors in one operation | every finding counted | 13 in one order, 4 in one cancel, 6 in one fill, all counted, none dropped | `make test TESTS=top_ecc_multi` |
| ECC reports past their mark | ingress stalls, every finding counted | 512 orders back to back with three singles each: ingress stalled in 935 of 1,959 offered cycles, all 1,536 findings counted, 492 notices dropped and counted in `NOTICE_DROPS` | `make test TESTS=top_ecc_stall` |
| Recovery from a double-bit error without a reset | | every kind of word restored or retired by a table write, and the next order on the account checked as usual | `make test TESTS=top_dbe_recovery` |
| Double-bit error in the tag of a wash entry's way | | orders on the key rejected with `ECC` and no payload finding, orders of other keys of the set with their own payload words counted, closes and retires applied with the payload word counted, WASH commands with `TBL_STATUS` as specified, and a buy zero to four cycles behind the close of the entry's last slot decided as specified | `make test TESTS=top_wash_tag_double` |
| Token buckets after a long idle time | | full after marks 2^31 refills old, after the rewrite of old marks and past the wrap of the 32-bit refill counter, with the scrub off and on; a bucket emptied after the rewrite keeps its deficit | `make test TESTS=top_thr_wrap` |
| Unit properties proved at reduced sizes | | seven properties proved: five in full (SECDED, report queue, free list, allocator, event-queue drain), the table read bounded to depth 14 and the verdict at c24 bounded to depth 27; 69 s for the whole run on eight cores | `make formal FORMAL_JOBS=7` |
| Working orders on distinct group and symbol pairs | 32K working orders | 32,768 at full size on 32,768 pairs, none refused | `make test TESTS=top_wash_s5` |
| Dense keys at the nominal sizes | 32K working orders and 64K positions, every key placed (specification, section Hashing and two-choice placement) | 32,768 orders numbered 1 to 2,048 in each of the 16 sessions at full size, all accepted; 32,768 positions of 4,096 accounts on 8 symbols at full size, all accepted; at the reduced sizes 2,048 consecutive IDs, 256 accounts on 8 symbols and 64 groups on 32 symbols, none refused; in the position unit alone 65,536 pairs of 256 accounts and 256 symbols at full size in either order, none refused | `make test TESTS="top_fill_index_all top_fill_positions_all top_fill_index top_fill_positions top_fill_wash exp_dense_account exp_dense_symbol"` |
| Ingress stalls on dense keys with events in every free slot | none | 0 in 32,801 cycles at full size: 16,384 orders on accounts 1 to 1,024 of one symbol, on symbols 1 to 1,024 of one account and on 64 accounts by 64 symbols, with an event in 16,383 of the 16,383 free slots and every verdict at c24 | `make test TESTS=top_dense_traffic` |
| Control-port responses | within `SUR_AXIL_WAIT` (16) cycles | longest wait seen with the master ready 3 cycles for a write and 2 for a read; table-register writes while a command is busy answered at once, `SLVERR` as specified | `make test TESTS="top_axil csr_directed"` |
| Init sweep after reset | | 8,196 cycles at full size and 1,031 at the reduced sizes of the CI tier | `make test TESTS="top_reasons top_sanitizer"` (log) |
| Write-buffer floor, bank-aligned stream of distinct keys | | 0.4998 operations per cycle | `make test TESTS=tbl_aligned` |
| Synthesized gate in gate-level simulation | passes one top-level test | full size, 3,469,860 cells and 651,514 registers, with the ASAP7 cell models and our macro models: the `sanitizer` test passed, 130 verdicts all at 24 cycles, in 734 s (322 s of CPU); at layout size (3,761,649 cells) in 213 s; these netlists are of release 1.0, and the gate-level runs were not repeated on release 1.1 | `make gate-sim GATE_NETLIST=build/synth/full/netlist.v GATE_PARAMS=` after `make synth SYNTH_RUNS=full`; at layout size `make gate-sim` after `make synth SYNTH_RUNS=layout` |
| Control outputs after reset from an unknown start | every control output known | the same full-size netlist from X, with every input unknown until reset: every valid, ready and `irq` low through reset and the two synchronizer cycles and 0 or 1 in every cycle after, the ID read answered during the init sweep, and the sweep ended 8,195 cycles after `rst_n` rose; 721 s (305 s of CPU); at layout size the same in 174 s with a sweep of 1,027 cycles; release 1.0 netlists, not repeated on release 1.1 | `make gate-sim GATE_TESTS=gate_reset_x`, netlists as above |
| Synthesized netlists equal to the RTL | | on the RTL of the Toeplitz hash, `sur_ing` proved at d749da1 in 51 s and `sur_evt` at 5f74e13 (its RTL since) in 5 s with x of the RTL left open in one place; `sur_wot` gave no answer after 1,253 s at d749da1 and after 1,038 s at 0164e81, on a loaded machine, and was proved at the layout depths in 935 s at 31d6899 with the FIFO read past its end mended; `make eq-synth` was not run after the timing changes of 182927d, whose routed netlists of eight blocks are proved (section Layout); `sur_arith`, `sur_csr`, `sur_vdt`, `sur_tbl`, `sur_map` and `sur_thr` proved on the release 1.0 RTL and not repeated since; `sur_exp` no answer within 3,600 s on release 1.0; `sur_wsh` and the whole gate not proved (`doc/known_issues.rst`) | `make eq-synth EQ_UNITS="sur_ing sur_evt sur_wot"`; the release 1.0 proofs unit by unit as `make synth-one RUN=UNIT:UNIT SYNTH_STAGES=1` and `make eq-one` |
| CI time | half an hour for all of CI; `.ci/run` within 75 minutes on two cores and 25 on eight | passed in a clean clone (empty `HOME`, `CI=true`) at b9a1544 in 48.0 minutes on eight cores while two layouts took six of them, with `make test` at 22.7 minutes (266 tests, 98.2 min of CPU), so it was not timed alone on the current RTL; earlier, alone but for a layout on three cores, in 14.8 minutes at 3e8c14d, and pinned to two cores (`taskset -c 0,1`) in 33.3 minutes at 60d2281 (tools README, section Run times) | `.ci/run` |
| Line and branch coverage of the RTL under every top-level test | 90% each | passed at a28d54c: 98.6% of line points (653 of 662) and 98.5% of branch points (1,336 of 1,356), 253 of 254 cover bins (the one left is listed with its reason), at reduced sizes in eight builds, all 75 runs passed in 22.4 minutes on six cores; `top_wash_s5`, `top_place_orders` and the two 32,768-order fill runs are left out (known issues, section Checks not run); not run since the Toeplitz hash and the FREE read | `make coverage` |
| Clock at the slow corner, synthesis estimate of the layout | 3,125 ps | `make synth` passes at commit 182927d in a clean clone, in 45 minutes while the regression and layouts shared the machine: full size +142 ps (3.67 M cells, 697,634 registers, 4,778 macros), layout size +125 ps (4.03 M cells), and every unit run, the thinnest `sur_exp` +12 ps, `sur_thr` +34 ps, `sur_tbl` +48 ps and `sur_wot` +67 ps (known issues, section Timing) | `make synth` |
| Area at full size, synthesis | none (the requirements estimate about 11 mm2 in about 4,000 macros) | 14.78 mm2 in 4,778 macros at commit 182927d; the position tables grew from 512 to 592 macros with the locate and open short of release 1.1. The register split of the design document (section Area and timing after synthesis) is that of the release 1.0 run | `make synth SYNTH_RUNS=full` |

## Layout

The full gate is 3.7 M cells, too large for one layout on our machines, so every unit is laid out on its own on
the stock OpenROAD flow for ASAP7. `make pnr` runs `make pnr-one` for each unit of `PNR_BLOCKS`, `PNR_JOBS` (2) at
a time with `PNR_CORES` (3) cores each, the longest first, and then writes the table of all of them to
`build/pnr/table.md` (`pnr/pnr_table`). A block that fails lets the others run and then fails `make pnr`.
`make pnr-one BLOCK=sur_evt` runs one block: it synthesizes the unit again with the inner stages kept, lays it out
from that netlist with the settings in `pnr/`, and proves the routed netlist equal to the RTL of the unit with the
equivalence checker (`make pnr-equiv BLOCK=...`). It stops when the synthesis estimate of the block misses the
clock. The tools that run each step are named in `tools/README.rst`.

A block is timed at 3,125 ps at the slow corner (WC: SS, 0.63 V, 100 C) and the fast corner (BC: FF, 0.77 V,
25 C), setup and hold at both, with the constraints of its synthesis run: the chip's port budget (30% of the
period as maximum, 50 ps as minimum delay on every input and output) or the unit's own file in `syn/`. The layout
constraints (`pnr/constraints.sdc`) read that file and change two things for a unit, each with its reason there:

- The port delays count from the clock's arrival at one register of the block (`-reference_pin`), at each corner,
  because in the chip every port of a unit is driven or read by a register of another unit on the same tree.
  Counted from the ideal clock, they asked for about the latency of the tree in hold buffers on every input bit
  (the clock reaches the registers of `sur_evt` after 97 to 228 ps at the slow corner), and the hold repair of
  `sur_vdt`, which started at -422 ps, gave up after 55,399 buffers.
- `rst_n` is timed as a registered input, recovery and removal included, because in the chip it leaves the reset
  synchronizer, where the chip's constraints have a false path from the asynchronous port.

A block passes when every signal net has wires, the router reports no DRC violation, no setup or hold slack is
negative at either corner after extraction, and the proof of equivalence ends with a pass.

Every unit past 40,000 cells with tables is laid out at reduced depths, and the rest whole:

| Unit | Laid out | Settings beyond the defaults of `pnr/config.mk` |
|---|---|---|
| `sur_ing`, `sur_evt`, `sur_vdt`, `sur_csr` | whole, full size | none |
| `sur_tbl` | whole, full size (the banked table that every table unit holds, with 32 `fakeram7_2048x39`) | core utilization 55%, hold margin 80 ps |
| `sur_map`, `sur_arith`, `sur_thr` | whole, at the depths of `pnr/params/UNIT.f` | none |
| `sur_exp`, `sur_wot` | whole, at depths at which every table stays in macros (`pnr/params/UNIT.f`) | `sur_exp`: hold margin 40 ps. `sur_wot`: the eight free-list macros placed by hand in one column with their pin edge to open core, off the M5 tracks and 1 um of M5 kept clear beside it (`pnr/free_list.tcl`), a fence that keeps the other macros 50 um away, a 6 um halo, hold margin 50 ps |
| `sur_wsh` | by parts: its payload, tag and location tables as blocks, then the unit around them | `pnr/sur_wsh/` |

The hold margins are those that the routed wires needed: write-data paths into the macros lost 22 to 50 ps between
the estimate after global routing and the extraction of the routed block. `sur_top` itself holds only the unit
instances and the two flops of the reset synchronizer, which are not laid out on their own.

The first table gives the blocks of `make pnr` at commit 420f6e1 (RTL of 182927d) in a clean clone, on the
shared eight-core machine while the regression and `make synth` ran beside it, by `make pnr PNR_JOBS=1
PNR_BLOCKS="sur_evt sur_ing sur_tbl sur_csr sur_map sur_vdt sur_arith sur_thr"`. All eight pass. Slacks are the
worst of the block at each corner after extraction, and TNS sums the negative ones.

| Block | Size | Cells | Macros | Die (um2) | Setup WC WNS / TNS (ps) | Hold WC (ps) | Setup BC WNS / TNS (ps) | Hold BC (ps) | DRC | Unrouted | Time (min) | Equivalence |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| sur_evt | full | 9747 | 5 | 4979 | 701 / 0 | 22 | 953 / 0 | 11 | 0 | 0 | 1.8 | equivalent in 0.1 min |
| sur_ing | full | 17556 | 0 | 4972 | 996 / 0 | 35 | 1095 / 0 | 13 | 0 | 0 | 2.5 | equivalent in 1.4 min |
| sur_tbl | full | 113979 | 32 | 210064 | 276 / 0 | 105 | 736 / 0 | 8 | 0 | 0 | 9.9 | equivalent in 0.7 min |
| sur_csr | full | 45077 | 0 | 11529 | 581 / 0 | 39 | 1372 / 0 | 9 | 0 | 0 | 2.8 | equivalent in 0.7 min |
| sur_map | ACCOUNTS=1024, GROUPS=256, LIMITS=256 | 93352 | 6 | 43857 | 1285 / 0 | 21 | 1689 / 0 | 5 | 0 | 0 | 4.5 | equivalent in 1.0 min |
| sur_vdt | full | 71460 | 33 | 23353 | 200 / 0 | 27 | 1198 / 0 | 13 | 0 | 0 | 3.0 | equivalent in 0.4 min |
| sur_arith | SYMBOLS=1024 | 35629 | 24 | 33320 | 709 / 0 | 32 | 1507 / 0 | 2 | 0 | 0 | 1.5 | equivalent in 0.6 min |
| sur_thr | ACCOUNTS=1024 | 143307 | 20 | 72617 | 757 / 0 | 56 | 1780 / 0 | 6 | 0 | 0 | 6.2 | equivalent in 1.8 min |

`sur_exp` and `sur_wot` were laid out by `make pnr PNR_BLOCKS=...` at 4229618 (RTL of 182927d) and do not pass:

| Block | Size | Cells | Macros | Die (um2) | Setup WC WNS / TNS (ps) | Hold WC (ps) | Setup BC WNS / TNS (ps) | Hold BC (ps) | DRC | Unrouted | Time (min) | Equivalence |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| sur_wot | ORDERS=1024, INDEX_SETS=256 | 846081 | 92 | 373806 | 376 / 0 | 38 | 1039 / 0 | -16 | 0 | 0 | 39.5 | equivalent in 10.0 min |

`sur_wot` misses hold at the fast corner by up to 16.5 ps at 45 write-data pins (`wd_in`) of the INDEX macros
`fakeram_256x128` of ways 6 and 7, with the 50 ps hold margin that the layout of 31d6899 had needed for one such
pin (-6.6 ps with 15 ps). Its routed netlist is proved equal to the RTL. `sur_exp` routed with no DRC
violation in 96 minutes, but its last step stopped when the disk filled while it wrote the parasitics, so it has no
timing after extraction and no proof. Its last finished layout, of d749da1 by the flow half of `make pnr-layout`
run by hand with the 40 ps margin, met every criterion (1,401,420 cells, +236 ps and +16 ps hold at WC, +778 ps
and +13 ps at BC, proved in 18.5 minutes). The last RTL change (b9a1544, thresholds of the write buffer that no
state reaches) left the synthesis figures of every unit that holds `sur_tbl` as they were and has not been laid out.

Cells are the standard cells of the routed block, buffers, taps and ties included, fillers not. Times are wall
time of the flow with three cores given to it. Hold repair roughly doubles the cells of the table units (`sur_tbl`
42,133 after synthesis, 113,979 routed).

`sur_wsh` is 2.5 M cells at the depths of `pnr/params/sur_wsh.f`, most of them in the write buffers of its
tables, and the floorplan of the flat unit alone took 7 GB, so it is laid out by parts. Synthesis keeps every
`sur_tbl` of the unit as an instance, named by its parameters (`sur_tbl__3e5cb1c63f7d1a5e` for the payload table
and so on), and each of the three kinds becomes a block of its own with its settings in
`pnr/sur_wsh/NAME/config.mk` and its parameters in `pnr/params/NAME.f`. `make pnr-one BLOCK=sur_wsh` synthesizes
the three tables and lets the flow lay them out and write their abstracts (`make pnr-parts`), then synthesizes
the unit around them and lays it out with the abstracts as macros and each block's own timing view at each corner
(`pnr/sur_wsh/config.mk`). Each block is proved equal to `sur_tbl` with its parameters, and the unit with the
blocks compared at their pins. The blocks are timed at their ports with the chip's budget, as any unit is.

| Block | Size | Cells | Macros | Die (um2) | Setup WC WNS / TNS (ps) | Hold WC (ps) | Setup BC WNS / TNS (ps) | Hold BC (ps) | DRC | Unrouted | Time (min) | Equivalence |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| payload, 4 in the unit | DEPTH=2048, DATA_W=1648 | 738389 | 64 | 611538 | 278 / 0 | 41 | 728 / 0 | -4 | 0 | 0 | 85 | equivalent in 17.1 min |
| tag, 16 in the unit | DEPTH=256, DATA_W=27 | 71992 | 0 | 17282 | 384 / 0 | 30 | 806 / 0 | 11 | 0 | 0 | 3 | equivalent in 0.4 min |
| location, 1 in the unit | DEPTH=2048, DATA_W=16 | 17552 | 8 | 11637 | 425 / 0 | 51 | 824 / 0 | 7 | 0 | 0 | 1.5 | equivalent in 0.2 min |

These blocks ran on the RTL of 31d6899, before the request cycle of `sur_tbl` changed, with a hold margin of
15 ps for the payload table, whose hold at the fast corner then missed by up to 3.7 ps at three write-data pins
of its bank macros. It now asks for 40 ps. Neither change has been laid out. The payload table took 85 minutes,
18 of them for its two timing views, and up to 10.2 GB. The unit itself (94,325 cells around 21 blocks, die
2,148 um square) has not been laid out to the end. Its power grid cannot reach blocks that route up to M7, and
with the blocks left unconnected it missed setup by 2.3 ns on paths that run from one block through the unit back
into blocks (`doc/known_issues.rst`, section Layout). `make pnr-one BLOCK=sur_wsh`, and with it `make pnr`,
therefore fails.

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

CI (`.ci/run`) runs, with `JOBS` set to the number of cores it has:

```
make lint test elab
make formal
make mutants
make mutants-eqy
```

`make lint` checks that every RTL file is as the formatter leaves it under `lint/verible_format.flags`, and runs
Verilator -Wall and slang on the full-size build and on the reduced-size layout build (`syn/layout_params.f`), and
slang on every testbench of both test tiers. `make elab` checks the whole design for latches, combinational loops
and undriven or multiply driven nets.

The simulation tests come in two tiers. `make test` runs the CI tier: every unit test and every top-level test but
the long ones, in the simulator on fixed seeds with assertions on. A top-level test of this tier runs at the table
sizes of the layout build (`REDUCED_SIZES` in `dv/tb/tests.mk`) unless it gives sizes of its own. `top_reasons` and
`top_wash_set_full` and `top_wash_tag_double` run at full size. `make regress` runs the CI tier, the long and full-size runs (`top_long`,
`top_long_hot`, `top_place_orders`, `top_wash_s5` and `top_model_check`), every mutant and the mutant proofs, and is
not part of CI. A
fragment adds a test to the CI tier with `TESTS +=` and to the regress tier alone with `REGRESS_TESTS +=`, and
`make test TESTS="top_long top_random"` runs any tests of either tier. A test run ends with one line
`N passed, N failed`, and tests named as failing in `doc/known_issues.rst` still run but do not fail it. The test
plan (section Running) lists the tiers and their sizes.

`make formal` proves properties of single units with SymbiYosys at reduced sizes and prints one line per proof
(test plan, section Property proofs). `make mutants` applies the deliberate test bugs of `dv/mutants.tsv`, each to
a copy of the RTL, and runs the test that must catch it. Each row names its test at the smallest size that catches
it and its tier: `make mutants` runs the rows of tier `ci` against the CI tier, and `make mutants-all`, which
`make regress` runs, takes every row. Every row is in tier `ci` at present, because the whole table of 91 rows ran
in under five minutes on two cores, and all 112 rows now run inside the 33.3 minutes of `.ci/run` on two
cores. `make mutants-eqy` runs the equivalence proofs of the rows that no test can kill.

On two cores (`taskset -c 0,1`) `.ci/run` passed in 33.3 minutes in a clean clone at 60d2281, and on eight cores
in 14.8 minutes at 3e8c14d (tools README, section Run times).

`make coverage` runs every top-level test under Verilator with line, branch and cover-point coverage, one build
per parameter set at reduced sizes, and fails below 90% line or branch coverage or on a failed run (test plan,
section Coverage). It runs outside CI, because its eight Verilator builds and 75 runs took 22.4 minutes with
six jobs on six cores at a28d54c (the run before, at 806cccb, took 72 minutes with two jobs on a loaded
machine). `make synth`, `make synth-one`, `make pnr` and `make model` also run outside CI.

Two more targets check synthesized netlists outside CI. `make gate-sim` runs `gate_sanitizer` (the `sanitizer` test
of `tb_top`) and `gate_reset_x` (the gate started from X, `dv/gate/tb_gate_reset.sv`) on a netlist with the ASAP7
cell models of the platform and the macro models of `dv/models`. By default it takes the netlist of `make synth
SYNTH_RUNS=layout`, whose run needs about 10 GB of memory, and `GATE_NETLIST` and `GATE_PARAMS` pick another. The
full-size netlist took 12.2 minutes for both tests side by side, and the layout-size netlist 174 s and 213 s one
after the other, on a loaded machine. `make eq-synth` synthesizes each unit with the inner stages that the
equivalence checker needs and proves each netlist equal to its RTL, and `make eq-one EQ_NAME=... EQ_TOP=...
EQ_NETLIST=...` proves one netlist, such as a routed one. Unit proofs took from 10 s to 21 minutes each, and
`sur_exp` ran past its one-hour budget (`doc/known_issues.rst`).

`make help` lists the targets, and build output goes under `build/`. CI (`.ci/run`) installs the Debian packages it
needs and expects the simulator, synthesis, proof and lint tools of `tools/README.rst` on the machine.
