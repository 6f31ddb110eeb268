# Jurmala-FH

Jurmala-FH is a market-data feed handler block in SystemVerilog. It takes up
to sixteen 25 Gb/s lines in A/B pairs plus a recovery line, arbitrates the
first arrival of every message, trims duplicates, buffers frames behind gaps
in a 1 MiB store on ASAP7 SRAM macros, requests retransmissions, and hands
each pair one in-order record stream, all on one 390.625 MHz clock.

```
 live line 0..15 --> jfh_line_rx --+                     cut-through
 recovery line   --> jfh_line_rx --+--> jfh_arb ------------------------> jfh_out (pair 0..7) --> record stream 0..7
                                         |   line buffers, feed table       ^
                                         |   buffered and fill frames       | drain (per pair)
                                         +------------------> jfh_gapbuf ---+
                                         | hole events, loss declarations   ^ loss and epoch closes
                                         +--> jfh_recover -------+          |
                                                 |               +----------+ (through jfh_arb)
                                                 +--> jfh_req_tx --> recovery TX
 APB <--> jfh_csr: configuration to every unit, counters from every unit
```

## Features

Each feature is exercised by the top-level tests named beside it (`make test`).

| feature | top-level tests |
|---|---|
| 64-bit AXI4-Stream ingress per line with an FCS flag, Ethernet with one optional 802.1Q tag, IPv4 with header checksum, UDP and the feed framing | `basic`, `errors`, `pairs`, `cover_reqvlan`, `edge_sizes` |
| feed matching by group and port per pair, and by port range on the recovery line | `pairs`, `recover`, `edge_match` |
| first-arrival arbitration per message range, with the losing line's copy deferred and replayed when the winner ends bad | `abort`, `abortbuf`, `sametime`, `skew`, `opposite`, `review_sr6`, `review_sr6_96`, `review_sr6_512`, `review_sr6_stall`, `edge_bothbad`, `edge_stress`, `mutant_lockabort` |
| message-level trimming of overlapping and straddling frames | `straddle`, `opposite`, `edge_sizes`, `edge_wrap`, `mutant_trimseq` |
| serial sequence order across the 64-bit wrap, and across the 8-bit wrap of the proof build | `edge_wrap`, `proof_wrap`, `proof_dr2` |
| paged gap buffer on fakeram7_256x256 macros with per-feed quotas and a reserved floor | `buffer_pages`, `buffer_quota`, `buffer_full`, `bigfill`, `cover_pressure` |
| drain that runs ahead across frames, lists and feeds | `drain`, `buffer_alldrain`, `drain_alternate`, `drain_trim`, `drain_backlog`, `drain_lists`, `edge_dr1`, `edge_dr2` |
| gap detection with a hold time, coalesced and rate-limited requests with retries, and IPv4 checksums checked by tshark | `reqlat`, `recover`, `buffer_holdtimer`, `buffer_rate`, `buffer_retry`, `buffer_txstall`, `edge_timers`, `edge_bigjump`, `edge_recfcs`, `edge_lineoff`, `mutant_burst` |
| loss declaration with GAP records, by retries, quota pressure, session change and disable | `lost`, `heartlost`, `late`, `hazard_quota`, `hazard_epoch`, `buffer_disable`, `edge_dr2`, `edge_storm`, `edge_bigjump`, `proof_dr2`, `mutant_lossstall` |
| heartbeats that reveal a gap | `heartbeat`, `heartlost`, `edge_heartbeat` |
| sessions ordered by value, session changes with SES records, a third session refused while the old epoch drains | `session`, `session_afirst`, `session_bfirst`, `session_heartbeat`, `hazard_sessions`, `hazard_epochfill`, `mutant_session` |
| one 64-bit AXI4-Stream record stream per pair with a packed sideband (MSG, END, GAP, SES), held under backpressure | every test; `stall`, `mutant_outready` |
| APB4 registers with 48-bit counters per line and per feed, feed disable with drain, and a C register header in `include/jfh_regs.h` | `registers`, `regmap`, `buffer_counters`, `buffer_disable`, `buffer_reenable`, `edge_apb`, `edge_disable`, `edge_inflight`, `edge_lineoff`, `mutant_linectrl` |
| reset in mid-traffic, and the first frame after reset | `reset`, `reset_first`, `edge_reset` |

Builds: large (16 lines, 32 feeds, 1 MiB), small (4 lines, 8 feeds,
256 KiB) and proof (2 lines, 2 feeds, 8 pages, 8-bit sequence), selected by
the file lists `rtl/jfh_large.f`, `rtl/jfh_small.f` and `rtl/jfh_proof.f`.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, records, feed rules, requests, events that meet |
| `doc/registers.rst` | register map |
| `doc/microarchitecture.rst` | units and the channels between them |
| `doc/gapbuf.rst` | gap buffer organization, drain pipeline and waits |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/verification.rst` | testbench, reference model, test plan and coverage |
| `doc/models.rst` | Murphi protocol models |
| `doc/formal.rst` | SymbiYosys proofs |

## Build and test

The tools are those of the OpenROAD flow image: Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, Verible, and Python. `.ci/run`
installs what the image lacks: scapy (PyPI) for the stimulus frames, tshark
for the request checksums, and lcov for the coverage report (Debian).

The test command, which CI runs through `.ci/run`, is

    make ci

It runs lint, elaboration, the proofs, the tests (built with coverage) and
the mutants side by side, then the coverage report, and closes with the test
summary.

| target | what it runs |
|---|---|
| `make lint` | Verible format check, Verilator `-Wall` and slang on the large and small builds |
| `make elab` | Yosys on the large, small and proof builds: no latch, loop, undriven or multiply driven net |
| `make test` | register header check, unit testbenches of `jfh_gapbuf` and `jfh_arb`, top-level suite at the small, large and proof builds; ends with `N passed, N failed`; `COVERAGE=1` builds the small testbenches with coverage |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report`: line and branch coverage of `rtl/` per unit and the cover bins |
| `make coverage-toggle` | the small top-level tests built with line, user and toggle coverage, and the report with a toggle column (outside CI) |
| `make formal` | SymbiYosys and abc proofs at the proof build |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` against their catching tests |
| `make model` | the Murphi models (outside CI) |
| `make synth UNIT=<module> BUILD_SIZE=large\|small` | Yosys and OpenSTA at the slow corner (outside CI) |
| `make pnr UNIT=<module>` | layout of one unit at the small build with the OpenROAD flow (outside CI) |
| `make gate UNIT=<module>` | top-level tests `basic`, `pairs`, `abort`, `drain` and `recover` with the unit's routed netlist in place of its RTL (outside CI) |

## Measured results

All figures come from the runs named. The simulation figures were measured
at this commit; the synthesis, layout, formal and model figures say which
state of the design they were taken on.

| target | requirement | measured | make target, test |
|---|---|---|---|
| cut-through latency, untagged in-order frames, idle output | within 6 cycles of ingress word 7 | 6 cycles, maximum over 40 frames | `make test`, `latency` |
| cut-through latency with both lines of the pair active, B 0 to 15 cycles behind A, 65- to 1,514-byte frames | within 6 cycles | 6 cycles at every skew, 448 frames | `make test`, `hazard_latency` |
| throughput, both lines of every pair at full rate, 96-byte frames, large build | nothing lost, output keeps up | 3,840 frames and 10,945 output beats in 6,485 cycles, nothing buffered or lost | `make test`, `throughput` |
| request latency | within 32 cycles of the revealing frame's tlast | 11 cycles, maximum over 6 gaps; 6 request frames pass tshark's IPv4 checksum check | `make test`, `reqlat` |
| drain | at most 2 idle cycles between drained records | 1 cycle in `drain` (163 records), `buffer_alldrain` (568), `drain_alternate` (1,003), `drain_trim` (63), `drain_backlog` (3,154) and `drain_lists` (119); 5 cycles in the unit stress test `gapbuf_dr12` (missed) | `make test` |
| clock | 390.625 MHz (2.56 ns) at the slow corner | met by the units measured below; `jfh_arb` and `jfh_gapbuf` not measured | `make synth`, `make pnr` |
| line and branch coverage of `rtl/` | 90 % each | lines 98.5 % (met), branches 77.1 % (missed); 84 of 99 cover bins hit | `make coverage` |
| mutants | 30, each killed by its catching test | 22 killed by their recorded tests, 7 survivors, 1 not searched to the end | `make mutants` |

Coverage comes from `make coverage` (the tests built with Verilator line
and user coverage, merged and reported with lcov), measured in one `make ci`
run on a clean clone.

| unit | lines | branches |
|---|---|---|
| `jfh_line_rx` | 98.7 % | 95.7 % |
| `jfh_arb` | 99.0 % | 64.5 % |
| `jfh_gapbuf` | 98.6 % | 97.8 % |
| `jfh_recover` | 90.1 % | 95.4 % |
| `jfh_req_tx` | 100 % | 100 % |
| `jfh_out` | 100 % | 98.8 % |
| `jfh_csr` | 99.4 % | 100 % |
| `rtl/` | 98.5 % | 77.1 % |

Proofs run under SymbiYosys at the proof build (2 lines, 2 feeds, 8 pages,
8-bit sequence) with the register values of the formal reference (hold,
timeout and retry bound of a few cycles). All are bounded. The results are
from the `make ci` run at this commit, where the longest task took under
five minutes.

| proof | mode | depth | result | make target |
|---|---|---|---|---|
| top: each sequence commits at most once and in order, nothing skipped without a GAP record, no page leaked or owned twice, every gap ends in a fill or GAP within its bound | bounded (abc bmc3) | 14 | pass | `make formal` |
| top, narrow traffic: the same assertions and seven scenario covers | bounded (abc bmc3) | 15 | assertions pass; heartbeat gap, disable with drain, commit and replay reached; recovery fill, loss with GAP and session change not reached | `make formal` |
| page ownership in `jfh_gapbuf` | bounded (abc bmc3) | 16 | pass | `make formal` |
| gap progress in `jfh_recover` within hold + (retries + 1) x timeout + rate wait | bounded (smtbmc yices) | 60 | pass | `make formal` |
| top, k-induction | prove, k = 4 | | undecided (induction step fails on `a_release_held`), not part of `make formal` | by hand |

| Murphi model | states | result | make target |
|---|---|---|---|
| feed rules, heartbeat and session plan | 7,123,363 | passed | `make model` |
| feed rules, plan of single frames | 9,393,458 | passed | `make model` |
| feed rules, three sessions (third session refused while the old epoch drains) | 1,110,481 | passed | `make model` |
| feed table pipeline, holds as built | 6,453 | passed | `make model` |

Synthesis runs one unit at a time (Yosys with the slang front end, ASAP7,
OpenSTA at the slow corner at 2.56 ns with 25 % input and output delays,
data pins only). The whole large build ran out of memory (about 20 GB) in
technology mapping earlier, and the whole small build was not synthesized.

| unit | build | cells | area (um2) | worst setup slack | make target |
|---|---|---|---|---|---|
| `jfh_line_rx` (one line) | large | 8,392 | | +653 ps | `make synth UNIT=jfh_line_rx` |
| `jfh_out` (one pair) | large | 13,803 | 1,711.5 | +389.1 ps | `make synth UNIT=jfh_out` |
| `jfh_req_tx` | large | 3,133 | 437.8 | +1,324.2 ps | `make synth UNIT=jfh_req_tx` |
| `jfh_recover` | large | 94,337 | 10,719.3 | +606.7 ps | `make synth UNIT=jfh_recover` |
| `jfh_csr` | large | 83,188 | 12,776.4 | +492.9 ps | `make synth UNIT=jfh_csr` |
| `jfh_arb` | | not measured | | | `make synth UNIT=jfh_arb` |
| `jfh_gapbuf` | | not measured | | | `make synth UNIT=jfh_gapbuf` |

Converting the hold time and the recovery timeout to cycles once at the
register write took `jfh_recover` from 103,451 to 94,337 cells. `jfh_csr`,
which now holds the converter, went from 78,653 to 83,188 cells, and its
worst path (feed clear, floor sum, floor check, refusal) lost slack from
+991.8 ps to +492.9 ps.

Layout runs at the small build, setup at the slow corner (WC) and hold at
the fast corner (BC), with minimum and maximum delays on every port.

| unit | cells | area (um2) | utilisation | setup slack | hold slack | router DRC | make target |
|---|---|---|---|---|---|---|---|
| `jfh_req_tx` | 3,714 | 474.4 | 43.7 % | +1,364.9 ps | +45.3 ps | 0 | `make pnr UNIT=jfh_req_tx` |
| `jfh_line_rx` | 7,615 | 944.2 | 44.0 % | +488.3 ps | +35.9 ps | 0 | `make pnr UNIT=jfh_line_rx` |

Both layouts route every net, and both synthesized netlists leave reset
with every control output known when started from X in Icarus. They were
run with the flow's own make on earlier states of the design, and their
reports were read with the committed `pnr/report.py`. The top-level test of
a synthesized netlist was not run.

## Known issues

Tests that fail are kept in the suite. `dv/known_failures.txt` names each
one with its reason, and `make test` reports them on their own line without
failing.

- `review_sr6_stall` and the unit test `arb_abort_cut_stalled`: data
  loss. With the output stalled inside line A's cut-through frame while
  every A frame aborts, line B overflows its line buffer and its frames are
  lost. The pair's buffer engine serves buffered frames strictly in
  decision order, so it waits for A's appended copy behind the cut-through
  frame that the stalled output holds. The fix is a read pointer per line
  in the buffer engine with entries retired in order.
- `gapbuf_dr12`: the drain target is missed in the unit stress test with
  every port at minimum frames, at 5 idle cycles against 2. A frame that
  commits just ahead of the drain reaches the drain channel about 8 cycles
  after its commit (action and pick registers, bank read, merger, emitter
  and any bank wait). Every top-level drain test meets the target.
- Branch coverage of `rtl/` misses its target (77.1 % against 90 %). Most
  missed points are in `jfh_arb` (64.5 %), whose branch points the unit and
  top-level builds enumerate differently, so the merge counts them per
  build. Fifteen cover bins are not hit, and the five gap-ending bins of
  `jfh_recover_feed_cov` read zero although their lines are reached. Toggle
  coverage is not measured, because it makes the coverage build about eight
  times larger than CI can compile. `doc/verification.rst` lists the blocks
  not reached and the cover bins not hit, each with its reason.
- The proofs are bounded. k-induction at the top does not close
  (`a_release_held` and `a_msg_next` need invariants that tie the monitors
  to the gap buffer's RAM contents and to the output walker). The top
  harness does not reach a fill from the recovery line, a declared loss
  with its GAP record or a session change by depth 15; these are listed in
  `formal/known_unreached.txt`. The gap bound at the top (30 cycles at the
  proof registers) exceeds the depth, so property 4 is proved only in
  `jfh_recover` alone and checked in every simulation by the bound checker.
- Mutants: seven of the 30 survive every candidate test (M04, M05, M18,
  M20, M29, M30, M35), and the search for M08 did not finish. None has a
  new test, an equivalence proof or a waiver yet. `make mutants` runs the
  22 rows with a recorded catching test and reports the others as not run.
  `doc/verification.rst` lists them.
- `jfh_arb` and `jfh_gapbuf` have no synthesis figures: their runs did not
  finish on the shared machine (`jfh_gapbuf` was stopped in technology
  mapping at 6.9 GB at the small build). The whole small build was not
  synthesized. Only `jfh_req_tx` and `jfh_line_rx` have been laid out.
- `jfh_arb` keeps its feed table in flops, about 43,000 bits in the large
  build, above the 4,096-bit limit for a storage array in flops. The frame
  header queues are in RAM.
- At a session change, the old epoch's holes reach the drain through the
  epoch close, which turns each into a GAP record, rather than as explicit
  loss ranges.
- The Murphi plan of heartbeats and sessions ran 739 s on the loaded
  machine, past the five-minute limit; it ran 249 s on an idle machine.
