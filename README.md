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
| 64-bit AXI4-Stream ingress per line with an FCS flag, Ethernet with one optional 802.1Q tag, IPv4 with header checksum, UDP and the feed framing | `basic`, `errors`, `pairs`, `cover_reqvlan`, `edge_sizes`, `cut_frame_bytes` |
| feed matching by group and port per pair, and by port range on the recovery line | `pairs`, `recover`, `edge_match` |
| first-arrival arbitration per message range, with the losing line's copy deferred and replayed when the winner ends bad | `abort`, `abortbuf`, `sametime`, `skew`, `opposite`, `review_sr6`, `review_sr6_96`, `review_sr6_512`, `review_sr6_stall`, `edge_bothbad`, `edge_stress`, `cover_retry`, `append_abort_replay`, `abort_hole_copy`, `recovery_under_fill`, `recovery_order` |
| message-level trimming of overlapping and straddling frames | `straddle`, `opposite`, `edge_sizes`, `edge_wrap`, `trim_straddle_inflight`, `trim_straddle_serial` |
| serial sequence order across the 64-bit wrap, and across the 8-bit wrap of the proof build | `edge_wrap`, `proof_wrap`, `proof_dr2` |
| paged gap buffer on fakeram7_256x256 macros with per-feed quotas, a reserved floor and a shared pool, with the requests of one cycle decided together | `buffer_pages`, `buffer_quota`, `buffer_full`, `bigfill`, `cover_pressure`, `pool_pressure`, `pool_samecycle`, `pool_race` |
| drain that runs ahead across frames, lists and feeds | `drain`, `buffer_alldrain`, `drain_alternate`, `drain_trim`, `drain_backlog`, `drain_lists`, `edge_dr1`, `edge_dr2`, `proof_switch` |
| gap detection with a hold time, coalesced and rate-limited requests with retries, and IPv4 checksums checked by tshark | `reqlat`, `recover`, `cover_report`, `buffer_holdtimer`, `buffer_rate`, `buffer_retry`, `buffer_txstall`, `edge_timers`, `edge_bigjump`, `edge_recfcs`, `edge_lineoff`, `request_burst` |
| loss declaration with GAP records, by retries, quota pressure, session change and disable | `lost`, `heartlost`, `late`, `hazard_quota`, `pool_race`, `cover_losstail`, `hazard_epoch`, `buffer_disable`, `edge_dr2`, `edge_storm`, `edge_bigjump`, `proof_dr2`, `loss_behind_backlog`, `disable_past_fifo` |
| heartbeats that reveal a gap | `heartbeat`, `heartlost`, `edge_heartbeat` |
| sessions ordered by value, session changes with SES records, a third session refused while the old epoch drains | `session`, `session_afirst`, `session_bfirst`, `session_heartbeat`, `hazard_sessions`, `hazard_epochfill`, `session_skew`, `session_readback` |
| one 64-bit AXI4-Stream record stream per pair with a packed sideband (MSG, END, GAP, SES), held under backpressure | every test; `stall`, `out_offer_stalled` |
| APB4 registers with 48-bit counters per line and per feed, feed disable with drain, and a C register header in `include/jfh_regs.h` | `registers`, `regmap`, `buffer_counters`, `buffer_disable`, `buffer_reenable`, `edge_apb`, `edge_disable`, `edge_inflight`, `edge_lineoff`, `line_ctrl_enable` |
| reset in mid-traffic, and the first frame after reset | `reset`, `reset_first`, `edge_reset` |
| all of the above at once on both pairs: skew, losses, aborts after cut-through, straddles, heartbeats, early, late and lost responses, a session change with a gap open, output stalls, quota refusals and a feed disabled and enabled again, drawn from the seed | `random_s1` to `random_s6` and the 18 further seeds of `RANDOM_SEEDS` in `dv/Makefile` |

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
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report`: line and branch coverage of `rtl/` per unit and the cover bins; fails below 90 % lines or branches of `rtl/`, or on a cover bin neither hit nor excluded in `dv/coverage_exclusions.tsv` |
| `make coverage-toggle` | the small top-level tests built with line, user and toggle coverage, and the report with a toggle column (outside CI) |
| `make formal` | SymbiYosys and abc proofs at the proof build |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` against their catching tests |
| `make unit-seeds` | the random tests of the `jfh_gapbuf` and `jfh_arb` unit testbenches at seeds 1 to `UNIT_SEEDS` (200), `SEED_JOBS` (3) runs at a time, with a summary per unit in `build/units/<unit>/seeds/summary.txt` (outside CI) |
| `make model` | the Murphi models (outside CI) |
| `make random-seeds SEEDS=200` | the random top-level mix at seeds 1 to 200, three at a time, with a summary of the failing seeds (outside CI) |
| `make synth UNIT=<module> BUILD_SIZE=large\|small` | Yosys and OpenSTA at the slow corner (outside CI) |
| `make pnr UNIT=<module>` | layout of one unit at the small build with the OpenROAD flow (outside CI) |
| `make gate UNIT=<module>` | top-level tests `basic`, `pairs`, `abort`, `drain` and `recover` with the unit's routed netlist in place of its RTL (outside CI) |

## Measured results

All figures come from the runs named. The simulation, coverage, proof and
mutant figures were measured in one `.ci/run` (`make ci`) on a clean clone
of this design, on 8 cores beside other runs, in 51 minutes: lint,
elaboration and the proofs passed, 218 tests passed, 0 failed, and 2 known
failures (`gapbuf_dr12` and `disable_past_fifo`), the mutants gave 28
killed and 2 waived, and the coverage report below. The synthesis and
layout figures say which state of the design they were taken on.

| target | requirement | measured | make target, test |
|---|---|---|---|
| cut-through latency, untagged in-order frames, idle output | within 6 cycles of ingress word 7 | 6 cycles, maximum over 40 frames | `make test`, `latency` |
| cut-through latency with both lines of the pair active, B 0 to 15 cycles behind A, 65- to 1,514-byte frames | within 6 cycles | 6 cycles at every skew, 448 frames | `make test`, `hazard_latency` |
| throughput, both lines of every pair at full rate, 96-byte frames, large build | nothing lost, output keeps up | 3,840 frames and 10,945 output beats in 6,485 cycles, nothing buffered or lost | `make test`, `throughput` |
| request latency | within 32 cycles of the revealing frame's tlast | 11 cycles, maximum over 6 gaps; 6 request frames pass tshark's IPv4 checksum check | `make test`, `reqlat` |
| drain | at most 2 idle cycles between drained records | missed: 4 cycles in `drain` (651 records measured), 3 in `drain_trim` (73) and `drain_backlog` (3,804), and 5 in the unit stress test `gapbuf_dr12`; met: 2 cycles in `loss_behind_backlog` (212) and `proof_switch` (180), 1 in `buffer_alldrain` (574), `drain_alternate` (1,021) and `drain_lists` (119), 0 in `edge_dr1` (86) and `edge_dr2` (34); the cycles before a record are counted from 20 cycles after its frame's tlast at the latest | `make -C dv run-<test>`, each test alone |
| clock | 390.625 MHz (2.56 ns) at the slow corner | met by `jfh_line_rx`, `jfh_out`, `jfh_req_tx`, `jfh_recover`, `jfh_csr` and `jfh_gapbuf` (+455.0 ps at the small build) in their unit runs; missed by the whole small build (-9.2 ps), by `jfh_arb` alone at the small build (-72.4 ps from an input port) and by its pair lane alone at the large build (-177.3 ps); see the known issues | `make synth`, `make pnr` |
| random mix, seeds 1 to 200, small build | every record and counter as the model | 200 seeds passed, 0 failed; 74 failed on the first run, before the fixes of the design and the testbench listed with the known issues | `make random-seeds SEEDS=200` |
| line and branch coverage of `rtl/` | 90 % each | lines 99.3 % and branches 98.7 % (both met); 98 of 99 cover bins hit | `make coverage` |
| toggle coverage of `rtl/` | none stated | 85.7 % over the first 46 small top-level tests, measured once outside CI | `make coverage-toggle` |
| mutants | 30, each killed by its catching test | 28 killed, 2 waived (M05 and M20, see the known issues) | `make mutants` |

The random tests of the unit testbenches also ran at seeds 1 to 200 each
with `make unit-seeds`, outside CI, on 8 cores beside other builds. The
every row was measured on this design. CI runs seeds 1 to 3 of each, seeds 10, 131, 154
and 169 of `arb_random_recovery`, and seeds 12 and 24 of
`gapbuf_proof_random`. In an earlier run the 400 runs of each unit took
4.8 minutes for `jfh_gapbuf` and 1.1 minutes for `jfh_arb`, three at a
time, after the unit binaries were built.

| test | unit, build | seeds | passed | failed | failing seeds | make target |
|---|---|---|---|---|---|---|
| `gapbuf_random` | `jfh_gapbuf`, small | 200 | 200 | 0 | none | `make unit-seeds` |
| `gapbuf_proof_random` | `jfh_gapbuf`, proof | 200 | 200 | 0 | none | `make unit-seeds` |
| `arb_random` | `jfh_arb`, small | 200 | 200 | 0 | none | `make unit-seeds` |
| `arb_random_recovery` | `jfh_arb`, small | 200 | 200 | 0 | none | `make unit-seeds` |

The first run of `gapbuf_proof_random` failed at 16 of the 200 seeds, all
at the proof build. Nine trimmed a frame across the 8-bit sequence wrap,
because the drain widened the difference of two sequences before
truncating it, which gave a trim of thousands of messages (and would have
given a wrong GAP count). Two released a page twice: a frame joined an
emptied list that still held its last page while a drain served the feed,
and both the list and the drain gave that page back. Five were refusals
that the unit model wrongly expected to be granted, because it did not
know that an emptied list may keep its last page. Both faults of
`jfh_gapbuf` are fixed, and seeds 24 and 12 joined the suite.

The first run of `arb_random_recovery` failed at 9 of the 200 seeds. At
10, 64, 88 and 150 line B's copy of the hole that line A's append opened
was decided in the cycle of A's END bad or the next, and `jfh_arb` dropped
it as a duplicate, so the range was lost from both lines. At 154 and 162 the
unit model dropped such a copy against A's speculative N where `jfh_arb`
deferred it. Both now defer the copy until A's END, as decision step 2 of
the interface specification states, and these six seeds pass. The next run
failed at 131, 169 and 185, each a fault of the testbench. At 169 line B's
copy of an aborted cut-through frame came while A's aborted append still
waited for its retire. The model counted that append as buffered and
expected the copy to be buffered too, while `jfh_arb` decided it after the
retire and cut it through. By the interface specification (First arrival
and replay) a frame that ends bad leaves the feed exactly as it was before
that frame, and the choice between the two paths changes latency only, so
the model now accepts either path while an aborted frame is still in its
backlog. At 131 and 185 the first frame after enable ended bad and line B's
copy became the first frame. The testbench matched the one D setting to the
withdrawn expectation of the aborted frame and then reported the copy's as
missing. It now matches a required expectation first. Seeds 131, 154 and
169 joined seed 10 in the suite.

Coverage merges the top-level tests of the small build with the unit tests
of `jfh_gapbuf` and `jfh_arb`. A line, branch arm or toggle counts once per
source point however many module copies and builds contain it, and is hit
when any of them took it.

| unit | lines | branches |
|---|---|---|
| `jfh_line_rx` | 100 % | 99.3 % |
| `jfh_arb` | 99.8 % | 99.5 % |
| `jfh_gapbuf` | 98.9 % | 97.8 % |
| `jfh_recover` | 97.6 % | 97.0 % |
| `jfh_req_tx` | 100 % | 100 % |
| `jfh_out` | 100 % | 100 % |
| `jfh_csr` | 99.4 % | 100 % |
| `rtl/` | 99.3 % | 98.7 % |

Proofs run at the proof build (2 lines, 2 feeds, 8 pages, 8-bit sequence)
with the proof-build registers of the formal reference: hold 1 cycle, one
retry, timeout 1 cycle, no rate limit. SymbiYosys builds each top model and
abc checks it, first the assertions joined into one output, then each
scenario. All results are bounded. Property 4 at the top is bounded by the
loss bound of 30 cycles plus the drain ahead of the GAP record, and
`life_bmc` runs past that bound from the cycle its gap opens. An unreached
scenario, an undecided or timed-out run, or a run short of its depth fails
`make formal`. Every property was also tried by k-induction, and no
induction step closes yet (section Induction of `doc/formal.rst`), so those
tasks run by hand and not in `make formal`. The page ownership run now
carries a ghost owner per page and the invariants that tie it to the free
list, the write ports, the list chains and the drains. The bounded rows are
from `make formal` at this commit (about 13 minutes with `FORMAL_JOBS=2` on
a loaded machine), and the induction rows from runs by hand.

| run | properties | mode, engine | depth | result | make target |
|---|---|---|---|---|---|
| `order_bmc`, free traffic | 1 to 4 at the top (13 assertions) | bounded, abc bmc3 | 15 | pass; heartbeat gap, disable with drain, commit and replay reached | `make formal` |
| `life_bmc`, one scripted gap life | 1 to 4 at the top | bounded, abc bmc3 | 70 | pass; session change, recovery fill and loss with GAP reached | `make formal` |
| `skew_bmc`, the same script with line B's frame in the same cycle | 1 to 4 at the top | bounded, abc bmc3 | 60 | pass | `make formal` |
| page ownership in `jfh_gapbuf`, with the ghost page owners and their invariants | 3 | bounded, abc bmc3 | 16 | pass | `make formal` |
| gap progress in `jfh_recover` | 4 | bounded, smtbmc yices | 60 | pass | `make formal` |
| `owner_prove`, k-induction in `jfh_gapbuf`, with the stream id invariants | 3 | prove, smtbmc yices | k = 4 | undecided, step fails `a_stream_list`, `a_stream_member` and `a_stream_order`; not part of `make formal` | by hand |
| `owner_prove` with the strict row age of `doc/formal.rst` | 3 | prove, smtbmc yices | k = 4 and 10 | undecided, step fails `a_row_age` | by hand |
| `owner_prove` with the strict row age | 3 | prove, abc pdr | | undecided, stopped at 1,800 s | by hand |
| `order_prove`, k-induction at the top | 1, 2 | prove, smtbmc yices | k = 4 | undecided, step fails `a_commit_next`; not part of `make formal` | by hand |
| `frame_prove`, k-induction at the top | 1 within a frame | prove, smtbmc yices | k = 4 | undecided, step fails `a_walk_count` | by hand |

| Murphi model | states | result | make target |
|---|---|---|---|
| feed rules, heartbeat and session plan | 7,118,177 | passed | `make model` |
| feed rules, plan of single frames | 9,372,904 | passed | `make model` |
| feed rules, three sessions (third session refused while the old epoch drains) | 1,107,663 | passed | `make model` |
| feed table pipeline, holds as built | 74,130 | passed | `make model` |

Synthesis runs one unit at a time (Yosys with the slang front end, ASAP7,
OpenSTA at the slow corner at 2.56 ns with 25 % input and output delays,
data pins only). The macros are black boxes from their LEF and Liberty
files. Each row names the state of the design it was taken on.

| unit | build | cells | flops | area (um2) | worst setup slack | make target |
|---|---|---|---|---|---|---|
| `jfh_line_rx` (one line) | large | 8,392 | 812 | 1,142.5 | +652.7 ps | `make synth UNIT=jfh_line_rx` |
| `jfh_out` (one pair) | large | 13,803 | | 1,711.5 | +389.1 ps | `make synth UNIT=jfh_out` |
| `jfh_req_tx` | large | 3,133 | | 437.8 | +1,324.2 ps | `make synth UNIT=jfh_req_tx` |
| `jfh_recover` | large | 94,337 | | 10,719.3 | +606.7 ps | `make synth UNIT=jfh_recover` |
| `jfh_csr` | large | 83,188 | | 12,776.4 | +492.9 ps | `make synth UNIT=jfh_csr` |
| `jfh_arb`, first attempt | small | 413,801 | 37,499 | 55,346.2 | -450.8 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb`, second attempt (feed view formed from the feed registers) | small | 404,625 | 35,939 | 53,814.3 | -203.8 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb`, third attempt (loss close registered) | small | 415,007 | 37,387 | 55,302.4 | -321.7 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb`, fourth attempt, before the fixes of the random runs | small | 417,994 | 38,199 | 55,844.1 | -62.0 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb`, fifth attempt, with arrival stamps in the header queues, before the recovery order was limited to the feed's own pair lane | small | 428,459 | 39,683 | 57,288.7 | -66.0 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb`, sixth attempt, with the recovery order limited to the feed's own pair lane and the first frame's deferral | small | 428,516 | 39,685 | 57,267.9 | -72.4 ps (missed) | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_arb_lane`, pair lane 7 with its two line buffers and decision stages, this design | large | 234,440 | 10,219 | 26,516.0 | -177.3 ps (missed) | `make synth UNIT=jfh_arb_lane VERILOG_TOP_PARAMS="LANE 7 RECOVERY 0"` |
| `jfh_arb_lane`, recovery lane with its line buffer and decision stages, this design | large | 127,650 | 5,292 | 13,836.7 | +365.6 ps | `make synth UNIT=jfh_arb_lane VERILOG_TOP_PARAMS="LANE 8 RECOVERY 1"` |
| `jfh_arb_feedtab`, the table's own logic with its 32 feed entries as black boxes, this design | large | 304,124 | 6,852 | 32,876.6 | +596.3 ps | `make synth UNIT=jfh_arb_feedtab SYNTH_BLACKBOXES="jfh_arb_feed"` |
| `jfh_arb_feed`, one feed entry with its feed view, this design | large | 17,054 | 1,379 | 1,962.8 | +404.1 ps | `make synth UNIT=jfh_arb_feed VERILOG_TOP_PARAMS="FEED 0"` |
| `jfh_arb_linebuf`, one line buffer, this design | large | 21,298 | 2,881 | 4,080.2 | +642.0 ps | `make synth UNIT=jfh_arb_linebuf` |
| `jfh_gapbuf`, first attempt (with 32 fakeram7_256x256 and 16 fakeregfile_128x64) | small | 312,770 | 35,133 | 131,720.7 | -2,194.8 ps (missed) | `make synth UNIT=jfh_gapbuf BUILD_SIZE=small` |
| `jfh_gapbuf`, second attempt, before the two fixes of the unit seed runs | small | 308,775 | 38,264 | 132,026.7 | +455.0 ps | `make synth UNIT=jfh_gapbuf BUILD_SIZE=small` |
| `jfh_gapbuf_rsv` | small | 7,127 | 456 | 881.9 | +756.5 ps | `make synth UNIT=jfh_gapbuf_rsv BUILD_SIZE=small` |
| `jfh_gapbuf_rsv` (9 lanes, 2 release ports, the parameter's default) | large | 36,778 | 1,762 | 4,432.0 | +49.9 ps | `make synth UNIT=jfh_gapbuf_rsv` |
| `jfh_gapbuf_rsv` (9 lanes, 9 release ports as in the unit), this design | large | 39,432 | 1,804 | 4,740.5 | +31.7 ps | `make synth UNIT=jfh_gapbuf_rsv VERILOG_TOP_PARAMS="NRELEASE 9"` |
| `jfh_gapbuf_drain` | small | 82,901 | 11,644 | | +276.5 ps | `make synth UNIT=jfh_gapbuf_drain BUILD_SIZE=small` |
| `jfh_gapbuf_drain` (with its issuer and emitter), before the stream id change | large | 126,442 | 11,816 | 14,492.1 | +270.3 ps | `make synth UNIT=jfh_gapbuf_drain` |
| `jfh_gapbuf_drain` (with its issuer and emitter), this design | large | 125,308 | 11,852 | 14,449.1 | +336.6 ps | `make synth UNIT=jfh_gapbuf_drain` |
| `jfh_gapbuf_issue`, this design | large | 28,389 | 919 | 2,766.3 | +661.7 ps | `make synth UNIT=jfh_gapbuf_issue` |
| `jfh_gapbuf_emit`, this design | large | 20,188 | 3,702 | 2,801.6 | +1,165.7 ps | `make synth UNIT=jfh_gapbuf_emit` |
| `jfh_gapbuf_write` (one write port), this design | large | 10,656 | 1,995 | 1,490.5 | +1,000.5 ps | `make synth UNIT=jfh_gapbuf_write` |
| `jfh_gapbuf_link` (16 readers as in the unit), this design | large | 5,932 | 61 | 9,422.9 | +243.7 ps | `make synth UNIT=jfh_gapbuf_link VERILOG_TOP_PARAMS="NREAD 16"` |
| `jfh_gapbuf_free` (18 release sources as in the unit), this design | large | 3,110 | 151 | 9,156.8 | +599.9 ps | `make synth UNIT=jfh_gapbuf_free VERILOG_TOP_PARAMS="NSOURCES 18"` |
| `jfh_out` (one pair), trim added behind the segment queue, this design | large | 13,635 | 1,469 | 1,711.4 | +334.7 ps | `make synth UNIT=jfh_out` |
| `jfh_top`, whole build, before the `jfh_gapbuf` timing changes | small | 816,495 | 85,353 | 199,145.3 | -2,610.2 ps (missed) | `make synth UNIT=jfh_top BUILD_SIZE=small` |
| `jfh_top`, whole build, after the `jfh_gapbuf` timing changes and before the loss tag and trim changes | small | 835,271 | 89,425 | 202,016.9 | -548.6 ps (missed) | `make synth UNIT=jfh_top BUILD_SIZE=small` |
| `jfh_top`, whole build, after the loss tag and trim changes, before the recovery order, first-frame, stream id and round-robin changes | small | 833,013 | 89,605 | 202,003.8 | -9.2 ps (missed) | `make synth UNIT=jfh_top BUILD_SIZE=small` |

The second `jfh_gapbuf` attempt meets the clock in every module. Its
reservation unit decides the requests of one cycle together from registered
headroom (section Reservations of `doc/gapbuf.rst`), the drain's row queue
heads are registers loaded with the header's end already formed, and a
list head update from the drain is registered before it reaches the list
state. The run took 30 minutes and 6.9 GB. The third `jfh_arb` attempt
moved the close port from -203.8 ps to +73.9 ps, but the lanes fell to
-321.7 ps on a path from a fresh header's admission in the line buffer
through the decision into the line buffer's read enable, and the feed table
stayed at -158.2 ps on the same admission path. The fourth attempt, on this
design, reads a decision's end state from its queued header only and picks
headers in arrival order. It misses by 62.0 ps from a header's input
(`rx_arb_hdr`) through the line buffer's admission into the decision's
registered serial compares, and the
feed table by 10.6 ps. The fifth attempt adds a 9-bit arrival stamp to
every header queue entry and orders the recovery lane against the pair
lanes by it. It ran before that order was limited to the lane of the
feed's own pair, which adds a 3-bit compare of registers per line beside
the stamp compare, and was not run again after that change. It misses by 66.0 ps on the same path from
`rx_arb_hdr` into `cmp_s2_q`, which passes through none of the new logic,
and the feed table meets the clock at +54.9 ps and the recovery lane at
+210.4 ps. The sixth attempt, on this design's `jfh_arb`, misses by
72.4 ps from `rx_arb_word_valid` at its 640 ps input delay through a line
buffer's END of the frame that holds a feed's tail lock, the lock's end in
the feed entry and the cut-through END's drain point set into the feed
table's drain point queue, and the pair lanes miss by 40.0 ps. Its total
negative slack is 12,181.5 ps, over the many bits of that queue. Both ends
of the worst path are met only if the END leaves a flop of `jfh_line_rx`
early enough, which the whole build did not check on this design.
`jfh_arb` runs took 22 to 48 minutes and 1.4 GB.

The first whole small build took 88 minutes and 7.9 GB. Its worst path ran
from a line buffer's allocation pointer through the buffer decision (the
reservation request arrives at about 1.2 ns) into the old lane-order
reservation chain, and the feed table was at -668.4 ps. The reset tree is
cut at the reset synchronizer's output flop, because it is buffered only in
layout.

The second whole small build ran on the design after the `jfh_gapbuf`
timing changes, before the fix of the tail-lock hole fault in `jfh_arb` and
before the two changes below. It took 112 minutes and 8.0 GB. Every unit
met the clock inside it except two paths across unit boundaries:

| unit | worst setup slack in the whole build |
|---|---|
| `jfh_gapbuf` | +364.1 ps |
| `jfh_arb` pair lanes | +60.1 ps |
| `jfh_arb` recovery lane | +497.3 ps |
| `jfh_arb` feed table | -548.6 ps (missed) |
| `jfh_line_rx` | +573.6 ps |
| `jfh_out` walker and beat stage | +479.9 ps and +1,530.8 ps |
| `jfh_out` segment queue, counted with the top level | -61.0 ps (missed) |
| `jfh_recover`, `jfh_req_tx`, `jfh_csr` | +770.3 ps, +1,623.2 ps, +1,043.4 ps |

A lane's 62.0 ps miss in the unit run starts at `rx_arb_hdr`, which is a
flop of `jfh_line_rx`, so it is met in the whole build. The feed table's
miss was a loop through two units. A feed's state formed the feed view's
frontier, `jfh_recover` selected it as the loss declaration's tag, and
every feed of `jfh_arb` compared the tag with its head hole before the
declaration was applied to the feed's state (3.07 ns). The feed table's
10.6 ps miss in the unit run is the second half of this path, from
`rec_arb_loss` at its input delay. `jfh_recover` now takes the tag at the
pick, one cycle ahead of the offer, so the declaration leaves flops. The
segment queue's miss ran from the decision's cut-through start in
`jfh_arb` through `jfh_out`'s header select and the 64-bit add of the trim.
`jfh_out` now carries the trim through the segment queue and adds it in
the beat stage.

The third whole small build ran after these two changes, on the design
before the fixes of the recovery lane's order, the response under a lock,
the first frame after enable, the drain's stream ids and the round-robin
indices. It took 61 minutes and 8.0 GB. Both cross-unit misses of the
second run are gone, and one path of a pair lane misses by 9.2 ps (30.3 ps
of negative slack in all):

| unit | cells | flops | worst setup slack in the whole build |
|---|---|---|---|
| `jfh_gapbuf` | 307,167 | 38,264 | +461.1 ps |
| `jfh_arb` pair lanes | 216,380 | 20,102 | -9.2 ps (missed) |
| `jfh_arb` feed table | 150,969 | 12,926 | +348.9 ps |
| `jfh_arb` recovery lane | 52,892 | 5,206 | +428.9 ps |
| `jfh_line_rx` | 33,218 | 3,930 | +573.6 ps |
| `jfh_csr` | 25,854 | 4,259 | +912.5 ps |
| `jfh_recover` | 16,591 | 1,561 | +708.8 ps |
| `jfh_out` walker and beat stage | 13,665 and 8,778 | 1,322 and 638 | +489.5 ps and +1,488.7 ps |
| `jfh_req_tx` | 3,203 | 493 | +1,616.0 ps |
| top level | 4,296 | 904 | +522.0 ps |

The missing path starts at line B's receive entry pointer in its line
buffer (`recv_entry_q`), which drives the entry select of every per-entry
field and reaches the compare with the decision's entry through about
580 ps of buffer chain. The compare gives the candidate's END in the same
cycle, which goes through the decision's fire and the lane into the read
enable of line A's line buffer RAM. A copy of the pointer kept for the
compares alone, or the END taken from a register, would take it off.

`jfh_gapbuf` as a whole does not fit in the machine's 23 GB at the large
build (6.9 GB at the small build, and about four times the cells), so its
modules are synthesized one at a time. A module that the unit instantiates
with parameters takes them from `VERILOG_TOP_PARAMS`, and `SYNTH_BLACKBOXES`
leaves named modules as black boxes, for example the unit's own logic with
`SYNTH_BLACKBOXES="jfh_gapbuf_drain jfh_gapbuf_write jfh_gapbuf_store
jfh_gapbuf_link jfh_gapbuf_free jfh_gapbuf_rsv"`. Such a run is flattened,
and OpenSTA treats the black boxes as unconstrained. At the large build the
drain engine with its issuer and emitter, the issuer and the emitter alone,
the write port, the link RAM and the reservation unit meet the clock (see
the table), each within 1.9 GB and 11 minutes. So does the free list, whose
worst path is its release arbitration between ports (+599.9 ps), but its
synthesis took 5.1 GB for 3,110 cells (see the `%` in the known issues).
The store (`VERILOG_TOP_PARAMS="NREAD 16 TAG_W 18"`) was not run at the
large build, because it could not run beside the whole small build, a
layout and the `jfh_arb` module runs, one synthesis at a time. The unit's
own logic, with the six modules above as black
boxes, was stopped after 65 minutes, 55 of them in ABC on the flattened
logic, at 3.6 GB, and has no figures at the large build. The drain's worst
path leaves through its `drain_feed_run` port with +270.3 ps at the 640 ps
output delay, and its other end is in the unit's own logic, so the drain's
choice over the 32 feeds of its pair is timed at the large build only up
to that port.

`jfh_arb` as a whole (`make synth UNIT=jfh_arb`) did not finish at the
large build. It was stopped after 75 minutes in technology mapping, with
its nine decision stages and 32 feed entries mapped and none of its lanes,
line buffers or the feed table, and it was growing past the memory left
beside the other runs. Its modules are therefore synthesized one at a
time, with the parameters that `jfh_arb` gives each instance. The pair lane is lane 7,
whose interlock compares its candidate's feed with those of the seven lower
lanes. The feed table runs with its 32 feed entries as black boxes, so its
interlock, update merge, loss path and drain point queues are timed from
its own flops and ports, and paths out of a feed entry are not timed there.
One feed entry runs alone. OpenSTA needed 23 and 22 minutes for the timing
updates of the two lanes and 2 minutes for the feed table.

The pair lane misses by 177.3 ps (62.0 ps at the small build). The path
starts at a fresh header (`rx_arb_hdr`, its area length), runs through the
line buffer's admission of that header against the free space, the lane's
choice between its two lines' candidates, which also waits on the table's
write flag of the candidate's feed (`tab_lane_dirty`, a 32-feed select),
and the buffer tree by which the chosen header reaches the compares, and
ends in the
chosen header's 64-bit end sum and the serial compares of the lock overlap
and the frontier (`cmp_s2_q`). The admission takes 650 ps of it, the
candidate choice and its buffer tree 520 ps and the compares 910 ps. The
second miss, 51.0 ps, runs from `rx_arb_word_valid` through the
candidate's END status into the decision stage and on to the read enable
of the line buffer's RAM. Both paths start at input ports at the 640 ps
input delay. In the whole small build, where `rx_arb_hdr` leaves a flop of
`jfh_line_rx`, the lane path met the clock at +60.1 ps, but the whole build
was not run at the large size. The 32-feed reads of the lanes, a feed's
state selected by the header's early feed number into the frontier select
(`read_frontier_q`), meet the clock at +320.3 ps in the pair lane and
+365.6 ps in the recovery lane, and the candidate feed that the pair lane
sends to the interlock of the higher lanes leaves at +187.0 ps at the
640 ps output delay.

The feed table's own logic meets the clock. Its worst path is the
interlock of a declared loss, from a lane's update at its input through the
compare of the nine lanes' feeds with the loss's feed into
`arb_rec_loss_ready` (+596.3 ps at the 640 ps input and output delays),
and its worst path into its own flops is the drain point queue of a lane
(+898.3 ps). The update merge ends in the feed entries, which are black
boxes there, so its delay is not timed in either run. A feed entry alone
meets the clock at +404.1 ps with its update at the 640 ps input delay.
The table's ABC mapping took 33 of its 42 minutes.
The drain's worst path runs from
its `list_drain_state` input to its `drain_feed_run` port with +336.6 ps at
the 640 ps input and output delays, and both ends are in the unit's own
logic, which was not run. Inside the drain the issuer meets the clock with
+811.6 ps, after the row count per stream id that now gates its take. That
run took 554 s.

Converting the hold time and the recovery timeout to cycles once at the
register write took `jfh_recover` from 103,451 to 94,337 cells, and
`jfh_csr`, which now holds the converter, from 78,653 to 83,188 cells.

Layout runs at the small build, setup at the slow corner (WC) and hold at
the fast corner (BC), with minimum and maximum delays on every port.

| unit | cells | area (um2) | utilisation | setup slack | hold slack | router DRC | make target |
|---|---|---|---|---|---|---|---|
| `jfh_req_tx` | 3,714 | 474.4 | 43.7 % | +1,364.9 ps | +45.3 ps | 0 | `make pnr UNIT=jfh_req_tx` |
| `jfh_line_rx` | 7,615 | 944.2 | 44.0 % | +488.3 ps | +35.9 ps | 0 | `make pnr UNIT=jfh_line_rx` |
| `jfh_out` | 14,135 | 1,694.6 | 42.6 % | +185.9 ps | +37.7 ps | 0 | `make pnr UNIT=jfh_out` |
| `jfh_recover` | 22,224 | 2,443.5 | 30.3 % | +489.4 ps | +38.4 ps | 0 | `make pnr UNIT=jfh_recover` |
| `jfh_csr` | 31,754 | 4,123.2 | 41.4 % | +709.8 ps | +37.6 ps | 0 | `make pnr UNIT=jfh_csr` |

Every layout routes every net, and every synthesized netlist leaves reset
with its control outputs known when started from X in Icarus (a tlast is
checked only while its tvalid is asserted). `jfh_req_tx` and `jfh_line_rx`
were run with the flow's own make on earlier states of the design and their
reports read with `pnr/report.py`; `jfh_out`, `jfh_recover` and `jfh_csr`
ran through `make pnr`. The routed `jfh_out` netlist, in all four pair instances of the
small build, passes the top-level tests `basic`, `pairs`, `abort`, `drain`
and `recover` (`make gate UNIT=jfh_out`), and so do the routed `jfh_csr`
netlist (`make gate UNIT=jfh_csr`) and the routed `jfh_recover` netlist
(`make gate UNIT=jfh_recover`, 5 of 5). The `jfh_recover` layout and its
gate run were taken on the design before the fixes of the recovery lane's
order, the response under a lock, the first frame after enable, the
drain's stream ids and the round-robin indices, none of which is in
`jfh_recover`.

`jfh_recover` has about 5,000 ports, so its die is sized for its pins, at
100 by 100 um with the pins on two metal layers each way. Its input ports
end at flops, and the hold repair after clock tree synthesis needed 4,492
buffers, more than the flow's cap of 20 % of the cells, so
`pnr/cts_repair.tcl` runs that repair with a cap of 50 %. In its last
run the detailed router peaked at 8.8 GB, and the flow took 101 minutes
(104 in all with the report and the reset check).

`jfh_csr` also has about 5,000 ports and is laid out the same way, on a die
of 110 by 110 um with the pins on two metal layers each way and the same
hold repair. Its third attempt signed off. The detailed router peaked at
11.3 GB. The flow took 185 minutes, of which about 17 were a pause of the
run to leave memory to a whole-build synthesis. The two earlier attempts sized the
die by utilisation and did not finish detailed route.

## Known issues

Tests that fail are kept in the suite. `dv/known_failures.txt` names each
one with its reason, and `make test` reports them on their own line without
failing.

- `gapbuf_dr12`: the drain target is missed in the unit stress test with
  every port at minimum frames, at 5 idle cycles against 2. A frame that
  commits just ahead of the drain reaches the drain channel about 8 cycles
  after its commit (action and pick registers, bank read, merger, emitter
  and any bank wait). The test's writes are slower than the drains, because
  the recovery lane carries the fills of all eight feeds, so each drain
  catches up and then waits for every commit. At seed 1, for example, feed
  2's frame [1017,1018) retires in cycle 306 while pair 0 serves feed 0,
  whose fill [1018,1019) retires in cycle 305. The fill's last word leaves
  in cycle 316 and feed 2's header in cycle 322, the 5 idle cycles. Only
  the testbench's records and retires were traced, not the drain's stages.
  Without a backlog the merger cannot run ahead of the emitter, so the end
  of one feed's stream, the load of the next and its first decision show at
  the output. Meeting the target there needs a shorter path from a commit
  or a stream switch to the drain channel, which has not been tried.
- `drain`, `drain_trim` and `drain_backlog`: the drain target is missed at
  the top level, at 4, 3 and 3 idle cycles against 2. The idle cycles before
  a drained record are counted from 20 cycles after its frame's `tlast` at
  the latest, 20 being the fewest seen from a `tlast` to a drained record at
  the port. A frame that commits while the drain waits for it reaches the
  port 23 or 24 cycles after its `tlast`, so a drain that catches up with
  the ingress shows the same latency as `gapbuf_dr12`. The worst case is in
  `drain` on pair 0: feed 0's MSG 1082 leaves in cycle 798, after feed 0's
  END 1080 ended in cycle 788, and its frame's `tlast` came in cycle 774.
- The random mix (`make random-seeds SEEDS=200`) failed 74 of 200 seeds
  on its first run. Every failing seed since has been traced, and the
  faults of the design that it found are fixed, each at its cause:
  - `jfh_arb` decided a fill that closed two holes as closing one, counted
    `FEED_LOST` wrongly at a session change, judged a recovery response against the head gap before its overlap
    with a live fill still arriving (`random_s22`, `random_s46`, directed
    test `recovery_under_fill`), let a pair lane's later header of a feed
    pass the recovery lane's earlier one (`random_s4`,
    `recovery_order`), counted holes past the hole FIFO that a fill had
    passed as lost at a disable (`random_s42`), and judged the other line's
    frame below the first frame after enable against that frame while it
    was still arriving, so its END bad lost the range (`random_s63`,
    `random_s80`).
  - `jfh_gapbuf`'s drain could take a queued row of an abandoned stream as
    its own when the two-bit stream id came round (`random_s40`, unit test
    `gapbuf_stream_tags`).
  The other failures were faults of the testbench: the gap bound after a
  loss (`random_s30` and five more), the request check behind a delayed
  GAP record (`random_s67`), exact counter checks where the interface
  specification allows the lead of D (`random_s5`, `random_s11`,
  `random_s20`), the model's order of recovery frames (`random_s50`,
  `random_s160`), its loss timing (`random_s92`, `random_s148`,
  `random_s171`, `random_s175`, `random_s189`, and `edge_storm`), its first
  lost range at a session change (`random_s161`), and the order of a
  deferred frame against a fresh one (`random_s3`, `random_s102`,
  `random_s150`). The seeds named, with seeds 1 to 6, 24 and 76, run in `make test`. On this
  design all 200 seeds pass.
- The check of a deferred frame's order accepts any later frame of
  another line up to the deferred frame's own line's next header of the
  feed, because the interface specification leaves that order free without
  a time bound. It sums the difference of each such pair per line, which
  is an upper bound and not an exact check: in seeds 1 to 6 and 150 the
  allowed difference of a line's trimmed messages is up to 11 on lines that
  had none, and that of a pair's duplicates rose by at most 1.
- `disable_past_fifo` fails: two holes past the hole FIFO that fills passed
  short of the highest hole ([1018,1020) by line B's frame and [1036,1038)
  by a response) are counted lost at the disable, so `FEED_RECOVERED` reads
  5 and `FEED_LOST` 4 where the rules give 7 and 2. The records, with GAP
  records for [1048,1050) and [1054,1056) only, are right.
- `FEED_RECOVERED` and `FEED_LOST` are exact at a disable or a session
  change only when every hole past the hole FIFO has been reported by the
  drain or passed by fills up to gap_hi. `jfh_arb` keeps the number of
  such holes and not their ranges, so when a fill passes some of them and
  stops short of gap_hi (a response split over frames, with the disable
  between them), the passed holes are counted lost instead of recovered.
  Counting them exactly needs their ranges in `jfh_arb`, or the number of
  GAP records of the drain's close reported back from `jfh_gapbuf`, and the
  architecture gives `jfh_arb` neither. No test covers this case.
- The arrival order between the recovery lane and a pair lane holds for
  headers of one feed that are ready to be decided in the same cycle, and
  for stamps less than 256 cycles apart. A recovery header that waits
  behind its own line's decision in flight or a header fetch can still be
  passed by a later live header of its feed, and the reverse.
- The clock is missed in three places, each after two attempts at its
  build. The whole small build (`make synth UNIT=jfh_top BUILD_SIZE=small`)
  misses by 9.2 ps from line B's receive entry pointer in a pair lane's
  line buffer through the candidate's END compare and the decision into
  line A's line buffer read enable (see the synthesis section for the
  cause and the fix proposed). Its earlier misses, 548.6 ps on the loss
  declaration loop and 61.0 ps into `jfh_out`'s segment queue, are fixed
  and met in that run. `jfh_arb` alone at the small build misses by 72.4 ps
  from `rx_arb_word_valid` into the feed table's drain point queue, and
  its lanes by 40.0 ps, on paths from input ports that leave flops of
  `jfh_line_rx` in the whole build (the whole build's earlier lane path
  from `rx_arb_hdr` was met there at +60.1 ps). At the large build, pair
  lane 7 of `jfh_arb` alone misses by 177.3 ps on the same lane path and
  by 51.0 ps from `rx_arb_word_valid` through the candidate's END status
  into the line buffer's read enable. Forming each line's serial compares
  from its own candidate and table read and selecting the registered
  compare record by the pick would take the candidate choice and its
  buffer tree off the first path, and taking the decision's END status
  from a register would take the ingress off the second. Neither was
  made. The whole large build was not synthesized: `jfh_arb` as a whole
  stopped unfinished at 75 minutes and `jfh_gapbuf` does not fit in
  memory, so both ran module by module. The store and the unit's own logic
  of `jfh_gapbuf` have no figures at the large build, the feed table of
  `jfh_arb` was timed with its feed entries as black boxes, and the
  drain's choice over 32 feeds is timed only up to the drain's port.
- The round-robin scans of `jfh_gapbuf_free`, `jfh_gapbuf_link` and
  `jfh_gapbuf_store` formed their rotated index with `%` on a signal,
  which the RTL rules do not allow (32-bit `$mod` cells in Yosys, and
  5.1 GB for the 3,110 cells of the free list at the large build). They
  now add the offset and subtract the count once when the sum reaches it.
  The synthesis figures of these three modules, the unit and the whole
  build were taken before that change and were not run again.
- Layout (`make pnr`) was not run for `jfh_arb` and `jfh_gapbuf`, so
  these two units have no layout, routed netlist or sign-off figures. At
  the small build they have about 418,000 and 309,000 cells, past what a
  machine of 23 GB can place and route here (`jfh_csr`, at 31,754 cells,
  took 185 minutes and 11.3 GB in the detailed router). By the per-module
  cell counts of the synthesis runs (about 105,000 per pair lane of
  `jfh_arb` and 82,000 per drain engine of `jfh_gapbuf`), a build reduced
  to one pair would still be past 100,000 cells. Their clock figures are
  those of the synthesis table and the whole small build.
  `jfh_line_rx` has no gate-level top test, because each of its instances
  has its own parameters and a netlist is laid out at one setting. Release
  1.0 is not named: the requirements' release sign-off asks for a passing
  layout of every unit, no negative slack and a synthesis of the full-size
  design, and none of these holds (see the clock above). No fault of the
  design is open in the random mix or the directed tests other than the
  counters of `disable_past_fifo`.
- The proofs of properties 1 to 3 are bounded (15 steps with free traffic,
  70 steps through a full gap life, 16 steps in `jfh_gapbuf`). No
  k-induction closes. In `jfh_gapbuf`, with a ghost owner per page and the
  invariants that tie it to the free list, the write ports, the list chains
  and the drains, the step fails at k = 4 on the streams of a drain
  (`a_stream_list`). On the way, a hazard of the drain was found: a row of
  an abandoned stream that is still queued when its two-bit stream id comes
  round would be taken by a later stream as its own, and its page released
  from the wrong list. The check of that case fired in drain 0 at seed 40
  of the random mix (`random_s40`). It is fixed: the issuer counts the rows of
  each stream id in flight and takes no stream under an id while rows of its
  previous stream remain, and a row of a finished stream is dropped at the
  queue head (section Stream ids of `doc/gapbuf.rst`). The checker
  `jfh_gapbuf_stream_chk` numbers streams in full and asserts in every
  simulation that the merger takes only its own stream's rows. The unit
  test `gapbuf_stream_tags` drives the case in every one of its 12 rounds
  and passes, and on the design before the fix it left a dead row at a
  queue head from its first round and ended with 12 frames of feed 0 not
  drained. `random_s40` now passes. At the top the
  step fails on `a_commit_next`, whose monitor is not yet tied to the
  frontier and drain point of each feed, and the part within a frame fails
  on `a_walk_count` of the output walker.
- Coverage: one cover bin is not hit, because a pool refusal from the
  floor cannot happen, and it is excluded with that reason in
  `dv/coverage_exclusions.tsv`. `make coverage` lists 25 lines and branch points not
  reached. Among them is the turn between the two lines' deferred
  candidates in `jfh_arb_lane` when both are ready in the same cycle, which
  may be unreachable (both are of one feed, whose decision in flight holds
  the other),
  the zero request burst of `jfh_recover` (taken as one, without a test),
  and points in `jfh_gapbuf`, `jfh_gapbuf_rsv` and `jfh_line_rx` that were
  not analysed. `doc/verification.rst` names each point by module and
  block, as of the coverage work. Of the 25 points of the last CI run,
  three (the drain report's `gap_hi` update in `jfh_arb_feed`, the retried
  candidates' turn in `jfh_arb_lane` and the unwritten word in
  `jfh_arb_linebuf`) were compared with those names, and the others were
  not. Toggle coverage is measured outside CI
  only, because it halves the simulation speed.
- Mutant M08 (`||` to `&&` in the lock-overlap test of `jfh_arb_decide`)
  survives every top-level test that was tried, because the deferral of a
  frame in the tail holder's hole covers most of what the overlap test
  did. Only the unit test `arb_response_under_fill` kills it, which is its
  catching test.
- Mutants M05 (`jfh_out_walk`) and M20 (`jfh_gapbuf_link`) are waived with
  their reasons in `dv/mutants/waived.tsv`. eqy proves M20 equivalent only
  at the proof build, where both scan directions give the same grant, and
  leaves 5 of 822 partitions of `jfh_out_walk` open for M05.
- `jfh_arb` keeps its feed table in flops, about 43,300 bits at the large
  build (11,629 flops at the small build). Every feed's state is read in
  parallel by the lanes' decision stages and by the feed view, and the
  entry behind a hole FIFO's head is read by every lane in the same cycle,
  so no part of it is a storage array that a 1R1W macro could hold. Line
  buffers and frame header queues are in RAM.
- At a session change, the old epoch's holes reach the drain through the
  epoch close, which turns each into a GAP record, rather than as explicit
  loss ranges.
- The drain point D moves when a record is handed to `jfh_out`, before it
  appears at the output port, and the reference model follows the port. In
  `edge_storm` (output ready 55 % of the time, up to 10 open holes) the
  duplicates, overflows and trimmed messages of each line and the RECOVERED
  and LOST counts of each feed are therefore checked within the difference
  that the interface specification allows for that lead, not exactly. The
  record streams and every other counter are compared exactly.
