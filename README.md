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
| 64-bit AXI4-Stream ingress per line with an FCS flag, Ethernet with one optional 802.1Q tag, IPv4 with header checksum, UDP and the feed framing | `basic`, `errors`, `pairs`, `cover_reqvlan`, `edge_sizes`, `cut_frame_bytes`, `line_cut_header`, `line_cut_area`, `line_cut_area_buffered`, `short_enable` |
| feed matching by group and port per pair, and by port range on the recovery line | `pairs`, `recover`, `edge_match`, `line_pair_move`, `line_pair_move_large` |
| first-arrival arbitration per message range, with the losing line's copy deferred and replayed when the winner ends bad | `abort`, `abortbuf`, `sametime`, `skew`, `opposite`, `review_sr6`, `review_sr6_96`, `review_sr6_512`, `review_sr6_stall`, `edge_bothbad`, `edge_stress`, `cover_retry`, `append_abort_replay`, `abort_hole_copy`, `recovery_under_fill`, `recovery_order` |
| message-level trimming of overlapping and straddling frames | `straddle`, `opposite`, `edge_sizes`, `edge_wrap`, `trim_straddle_inflight`, `trim_straddle_serial`, `fill_past_n`, `large_fill_past_n`, `cut_trimmed` |
| serial sequence order across the 64-bit wrap, and across the 8-bit wrap of the proof build | `edge_wrap`, `proof_wrap`, `proof_dr2` |
| paged gap buffer on fakeram7_256x256 macros with per-feed quotas, a reserved floor and a shared pool, with the requests of one cycle decided together | `buffer_pages`, `buffer_quota`, `buffer_full`, `bigfill`, `cover_pressure`, `pool_pressure`, `pool_samecycle`, `pool_race`, `quota_zero`, `quota_one`, `proof_quota_zero`, `refuse_twice`, `refuse_pairs`, `proof_refuse_twice`, `refuse_one_line`, `refuse_gap_stall` |
| drain that runs ahead across frames, lists and feeds | `drain`, `buffer_alldrain`, `drain_alternate`, `drain_trim`, `drain_backlog`, `drain_lists`, `edge_dr1`, `edge_dr2`, `proof_switch`, `large_covered_head` |
| gap detection with a hold time, coalesced and rate-limited requests with retries, and IPv4 checksums checked by tshark | `reqlat`, `recover`, `cover_report`, `buffer_holdtimer`, `buffer_rate`, `buffer_retry`, `buffer_txstall`, `edge_timers`, `edge_bigjump`, `edge_recfcs`, `edge_lineoff`, `request_burst`, `hole_overtaken`, `large_hole_overtaken`, `proof_hole_overtaken`, `keep_past_fifo`, `review_hc1`, `review_hc2`, `proof_review_hc3`, `proof_review_hc4`, `review_hc5` |
| every hole counted once in `FEED_GAPS` and once in `FEED_RECOVERED` or `FEED_LOST`, however many lie past the hole FIFO, with `FEED_LOST` equal to the GAP records; checked at rest after every test | `unkept_rounds`, `large_unkept_rounds`, `proof_unkept_rounds`, `unkept_long_frame`, `unkept_session_passed`, `unkept_disable_passed`, `disable_past_fifo`, `edge_storm` |
| loss declaration with GAP records, by retries, quota pressure, session change and disable | `lost`, `heartlost`, `late`, `hazard_quota`, `pool_race`, `cover_losstail`, `hazard_epoch`, `buffer_disable`, `edge_dr2`, `edge_storm`, `edge_bigjump`, `proof_dr2`, `loss_behind_backlog`, `disable_past_fifo`, `quota_zero`, `quota_one`, `refuse_disable`, `refuse_session`, `disable_old_epoch`, `large_disable_old_epoch`, `proof_disable_old_epoch`, `disable_old_epoch_low`, `loss_old_epoch` |
| heartbeats that reveal a gap, decided at word 7 against frames of the other line | `heartbeat`, `heartlost`, `edge_heartbeat`, `beat_first_skew`, `large_beat_first_skew`, `proof_beat_first_skew`, `beat_started_skew`, `large_beat_started_skew`, `proof_beat_started_skew`, `beat_request` |
| sessions ordered by value, session changes with SES records, a third session refused while the old epoch drains | `session`, `session_afirst`, `session_bfirst`, `session_heartbeat`, `hazard_sessions`, `hazard_epochfill`, `session_skew`, `session_readback`, `refuse_session`, `refuse_session_copy`, `report_session` |
| one 64-bit AXI4-Stream record stream per pair with a packed sideband (MSG, END, GAP, SES), held under backpressure | every test; `stall`, `out_offer_stalled` |
| APB4 registers with 48-bit counters per line and per feed, feed disable with drain, and a C register header in `include/jfh_regs.h` | `registers`, `regmap`, `buffer_counters`, `buffer_disable`, `buffer_reenable`, `edge_apb`, `edge_disable`, `edge_inflight`, `edge_lineoff`, `line_ctrl_enable`, `line_disable_decided`, `disable_deferred_top`, `disable_busy_wait`, `disable_report`, `proof_disable_report`, `review_hb1`, `review_hb2`, `review_hb3` |
| reset in mid-traffic, and the first frame after reset | `reset`, `reset_first`, `edge_reset` |
| all of the above at once on both pairs: skew, losses, aborts after cut-through, straddles, heartbeats, early, late and lost responses, a session change with a gap open, output stalls, quota refusals and a feed disabled and enabled again, drawn from the seed | `random_s1` to `random_s6` and the 24 further seeds of `RANDOM_SEEDS` in `dv/Makefile` |

Builds: large (16 lines, 32 feeds, 1 MiB), small (4 lines, 8 feeds,
256 KiB), proof (2 lines, 2 feeds, 8 pages, 8-bit sequence) and layout (the
proof build with 32 pages and 128-word line buffers, so that the store and
the line buffers stay on their macros), selected by the file lists
`rtl/jfh_large.f`, `rtl/jfh_small.f`, `rtl/jfh_proof.f` and
`rtl/jfh_layout.f`. The layout build is linted, elaborated and laid out,
and the testbench runs it as its proof build in the gate tests.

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
| `make lint` | Verible format check, Verilator `-Wall` and slang on the large, small and layout builds |
| `make elab` | Yosys on the large, small, proof and layout builds: no latch, loop, undriven or multiply driven net |
| `make test` | register header check, unit testbenches of `jfh_gapbuf` and `jfh_arb`, top-level suite at the small, large and proof builds; ends with `N passed, N failed`; `COVERAGE=1` builds the small testbenches with coverage |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report`: line and branch coverage of `rtl/` per unit and the cover bins; fails below 90 % lines or branches of `rtl/`, or on a cover bin neither hit nor excluded in `dv/coverage_exclusions.tsv` |
| `make coverage-toggle` | the small top-level tests built with line, user and toggle coverage, and the report with a toggle column (outside CI) |
| `make formal` | SymbiYosys and abc proofs at the proof build |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv` against their catching tests |
| `make unit-seeds` | the random tests of the `jfh_gapbuf` and `jfh_arb` unit testbenches at seeds 1 to `UNIT_SEEDS` (200), `SEED_JOBS` (3) runs at a time, with a summary per unit in `build/units/<unit>/seeds/summary.txt` (outside CI) |
| `make model` | the Murphi models (outside CI) |
| `make random-seeds SEEDS=200` | the random top-level mix at seeds 1 to 200, three at a time, with a summary of the failing seeds (outside CI) |
| `make synth` | Yosys and OpenSTA at the slow corner with `pnr/constraint.sdc`, of `jfh_top` at the large build unless `UNIT=<module>` and `BUILD_SIZE=small` say otherwise; it reports the slack and does not fail on it (outside CI) |
| `make pnr` | layout of every unit in turn with the OpenROAD flow, each checked against the sign-off rules of the Layout section, with a summary line per unit; fails if any unit fails; `UNIT=<module>` lays out one unit (outside CI) |
| `make gate UNIT=<module>` | top-level tests with the unit's routed netlist from `make pnr` in place of its RTL, at the build it was laid out at: `basic`, `pairs`, `abort`, `drain_alternate` and `recover` at the small build, `proof_dr2` and `proof_switch` at the layout build (outside CI) |

## Measured results

All figures come from the runs named. The simulation, coverage, proof and
mutant figures were measured in one `.ci/run` (`make ci`) on a clean clone
with an empty HOME, on 8 cores beside the layouts of `jfh_csr` and
`jfh_arb`, in 68 minutes: lint, elaboration and the proofs passed, 298
tests passed and 0 failed with 6 known failures, the mutants gave 28 killed
and 2 waived, and the coverage report below passed. The random runs over
many seeds were made on the same design. The synthesis and layout figures
say which state of the design and which constraints they were taken on.

| target | requirement | measured | make target, test |
|---|---|---|---|
| cut-through latency, untagged in-order frames, idle output | within 6 cycles of ingress word 7 | 6 cycles, maximum over 40 frames | `make test`, `latency` |
| cut-through latency with both lines of the pair active, B 0 to 15 cycles behind A, 65- to 1,514-byte frames | within 6 cycles | 6 cycles at every skew, 448 frames, no in-order frame buffered | `make test`, `hazard_latency` |
| throughput, both lines of every pair at full rate, 96-byte frames, large build | nothing lost, output keeps up | 3,840 frames and 10,945 output beats in 6,485 cycles, nothing buffered or lost | `make test`, `throughput` |
| request latency | within 32 cycles of the revealing frame's tlast | 11 cycles, maximum over 6 gaps; 6 request frames pass tshark's IPv4 checksum check | `make test`, `reqlat` |
| drain | at most 2 idle cycles between drained records | missed: 4 cycles in `drain`, 3 in `drain_trim` and `drain_backlog`, and 5 in the unit stress test `gapbuf_dr12`; met: 2 cycles in `loss_behind_backlog` and `proof_switch`, 1 in `buffer_alldrain`, `drain_alternate` and `drain_lists`, 0 in `edge_dr1` and `edge_dr2`. The idle cycles before a record count from 20 cycles after its frame's tlast at the latest, the fewest cycles from a tlast to its first drained record that any test shows | `make test`, each test named |
| clock | 390.625 MHz (2.56 ns) at the slow corner | see Synthesis and Layout, and the known issues | `make synth`, `make pnr` |
| random mix, small build | every record and counter as the model | 30 of the 30 seeds of `RANDOM_SEEDS` passed in that run | `make test`, `random_s<n>` |
| random mix over seeds 1 to 600, small build | every record and counter as the model | seeds 1 to 300 passed 300 of 300 on this release's design. Before its mends, seeds 301 to 600 passed 297 of 300: seeds 392 and 420 failed on the testbench's exact check of `FEED_GAPS` and `FEED_RECOVERED` where the interface specification leaves free the order of a deferred frame and a fresh frame of the other line, which was mended in the testbench, and seed 467 found a heartbeat decided after a later frame of the other line, mended in the design. All three are in `RANDOM_SEEDS` | `make random-seeds SEEDS=300`; seeds 301 to 600 ran with the same command line per seed outside make |
| random unit tests, seeds 1 to 200 | every check and assertion passes | `gapbuf_random` 200 of 200 at the small build and 200 of 200 at the proof build, `arb_random` and `arb_random_recovery` 200 of 200 each at the small build, on this release's design. A first run failed `arb_random` at seed 189, where the testbench compared the cut start of a first frame that ended bad in that cycle with the stream position that the other line's frame had already taken; the testbench now holds a first frame to its own start | `make unit-seeds` |
| line and branch coverage of `rtl/` | 90 % each | lines 99.5 % and branches 98.9 % (both met); 98 of 99 cover bins hit, and the one unreachable bin excluded with its reason | `make coverage` |
| toggle coverage of `rtl/` | none stated | 85.7 % over the first 46 small top-level tests, measured once outside CI on an earlier design | `make coverage-toggle` |
| mutants | 30, each killed by its catching test | 28 killed, 2 waived (M05 and M20, see the known issues) | `make mutants` |

Coverage merges the top-level tests of the small build with the unit tests
of `jfh_gapbuf` and `jfh_arb`. A line or branch arm counts once per source
point however many module copies and builds contain it, and is hit when any
of them took it. The report fails below 90 % of lines or branches of `rtl/`,
and on a cover bin that is neither hit nor excluded with its reason in
`dv/coverage_exclusions.tsv`.

| unit | lines | branches |
|---|---|---|
| `jfh_line_rx` | 100 % | 99.3 % |
| `jfh_arb` | 99.8 % | 99.6 % |
| `jfh_gapbuf` | 98.9 % | 97.9 % |
| `jfh_recover` | 100 % | 96.9 % |
| `jfh_req_tx` | 100 % | 100 % |
| `jfh_out` | 100 % | 100 % |
| `jfh_csr` | 99.4 % | 100 % |
| `rtl/` | 99.5 % | 98.8 % |

23 lines and branch points are not reached. `doc/verification.rst` names
the points of an earlier run by module and block, and the present list was
not compared with it.

Proofs run at the proof build (2 lines, 2 feeds, 8 pages, 8-bit sequence)
with the proof-build registers of the formal reference: hold 1 cycle, one
retry, timeout 1 cycle, no rate limit. All results in `make formal` are
bounded. Property 4 at the top is bounded by the loss bound of 30 cycles
plus the drain ahead of the GAP record, and `life_bmc` runs past that bound
from the cycle its gap opens. An unreached scenario, an undecided or
timed-out run, or a run short of its depth fails `make formal`. The
k-induction tasks of `doc/formal.rst` do not close and run by hand only; the
rows marked by hand were taken on earlier states of the design.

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

The Murphi models of `model/` contain this release's decision rules: the
quota refusal and the hole that a refused frame opens, the refused session
change, the live head fill that ends past N, the disable with open holes,
the drain's hole report held while a decision of its feed is in flight, and
the in-order frame that waits for the GAP record of a declared loss. What
each run leaves out is given in the protocol models document.

| Murphi model | states | result | make target |
|---|---|---|---|
| feed rules, heartbeat and session plan | 9,659,622 | passed | `make model` |
| feed rules, plan of single frames | 5,555,249 | passed | `make model` |
| feed rules, three sessions, one quota refusal | 4,571,813 | passed | `make model` |
| feed rules, lines framed differently, two quota refusals and a disable | 4,531,013 | passed | `make model` |
| feed table pipeline, holds as built | 126,064 | passed | `make model` |
| feed table pipeline, drain hole report | 6,160 | passed | `make model` |
| feed table pipeline, loss with nothing buffered | 11,882 | passed | `make model` |

## Synthesis

Every synthesis and unit layout reads one constraint file,
`pnr/constraint.sdc`. Port delays count from the clock arrival at a flop of
the unit, which stands for the neighbour's launching or capturing flop. At
a boundary between two units the maximum input delay and the maximum
output delay sum to the period. Each side gets half by default, and the
ports named in the file carry the arrival that their driving module shows
in its own synthesis, with a margin, each with its reason. The block's own
inputs (MAC, PTP, APB and the ready of the record and request streams),
rst_n inside a unit and the configuration outputs of `jfh_csr` arrive at a
quarter period, and the block's own outputs must arrive by three quarters of
the period, so the logic outside keeps a quarter period on each side. The minimum
input delay is 30 ps, the clock to Q of a DFFHQNx1 at the fast corner, and
outputs are held from the clock edge. The clock carries 50 ps of setup and
20 ps of hold uncertainty for the skew between the trees of two units,
inputs are driven by a BUFx2 and outputs carry 4 fF. rst_n is not timed in
`jfh_top`, where it only reaches the reset synchronizer, nor in the
synthesis of a unit, because the reset tree is buffered only in layout.

Synthesis uses Yosys with the slang front end on ASAP7 and OpenSTA at the
slow corner, data pins only. The macros are black boxes from their LEF and
Liberty files. In the whole build the reset synchronizer's output flop is
left out of timing, because the reset tree is unbuffered before placement
and its slew would otherwise reach every gate that Yosys fed with the
reset.

| unit | build | cells | flops | area (um2) | worst setup slack | make target |
|---|---|---|---|---|---|---|
| `jfh_top`, whole build | small | 916,177 | 98,164 | 212,837.4 | +225.2 ps | `make synth UNIT=jfh_top BUILD_SIZE=small` |
| `jfh_arb` | small | 486,787 | 44,720 | 64,490.8 | +7.0 ps | `make synth UNIT=jfh_arb BUILD_SIZE=small` |
| `jfh_gapbuf` | small | 326,228 | 40,312 | 134,299.7 | +106.3 ps | `make synth UNIT=jfh_gapbuf BUILD_SIZE=small` |
| `jfh_recover` | small | 16,674 | 1,553 | 2,078.4 | +92.6 ps | `make synth UNIT=jfh_recover BUILD_SIZE=small` |
| `jfh_req_tx` | small | 3,066 | 493 | 431.2 | +632.6 ps | `make synth UNIT=jfh_req_tx BUILD_SIZE=small` |
| `jfh_csr` | small | 24,709 | 4,259 | 3,718.8 | +330.0 ps | `make synth UNIT=jfh_csr BUILD_SIZE=small` |
| `jfh_line_rx` (one line) | small | 6,681 | 791 | 876.1 | +210.3 ps | `make synth UNIT=jfh_line_rx BUILD_SIZE=small` |
| `jfh_out` (one pair) | small | 13,338 | 1,435 | 1,668.7 | +103.4 ps | `make synth UNIT=jfh_out BUILD_SIZE=small` |

The whole build took 48 minutes and 3.5 GB, before the emitter's drained
feed was given a reset. Its worst path lies in a pair lane of `jfh_arb`
(+225.2 ps), every other unit keeps +315.7 ps or more, and its total
negative slack is zero. A unit alone is timed against the budgets of the
constraint file at its ports, so its figure differs from the same logic in
the whole build. The `jfh_req_tx`, `jfh_csr`, `jfh_line_rx` and `jfh_out`
rows were taken on the design before this release's refusal rules, the
`jfh_recover` row before the mends of the heartbeat decision and the
disable close, which did not change those units, and before its two unused
inputs were removed. The `jfh_gapbuf` row was taken before its emitter's
drained feed was given a reset. In `jfh_arb` alone the worst path runs between two of its ports, from a
feed entry's register to `arb_feed_view`. Its pair lanes keep +91.9 ps, its
feed table +163.8 ps and its recovery lane +398.7 ps. The cut-through start
that `jfh_arb` offers no longer depends on `out_arb_idle`, because `jfh_out`
takes an offered start only while it is idle. Each feed entry keeps the
count of holes past the hole FIFO, two serial points and the drain pass of
its pair in registers, about 300 flops a feed.

The runs below used the earlier constraints (every port at 640 ps maximum
and 128 ps minimum delay from the ideal edge, no uncertainty, driving cell
or load) and the design before this release's mends. They are the latest
figures at the large build, where no whole unit of `jfh_arb` or `jfh_gapbuf`
has been synthesized.

| unit | build | cells | flops | area (um2) | worst setup slack | make target |
|---|---|---|---|---|---|---|
| `jfh_arb_lane`, pair lane 7 with its two line buffers and decision stages | large | 234,440 | 10,219 | 26,516.0 | -177.3 ps (missed) | `make synth UNIT=jfh_arb_lane VERILOG_TOP_PARAMS="LANE 7 RECOVERY 0"` |
| `jfh_arb_lane`, recovery lane | large | 127,650 | 5,292 | 13,836.7 | +365.6 ps | `make synth UNIT=jfh_arb_lane VERILOG_TOP_PARAMS="LANE 8 RECOVERY 1"` |
| `jfh_arb_feedtab`, its 32 feed entries as black boxes | large | 304,124 | 6,852 | 32,876.6 | +596.3 ps | `make synth UNIT=jfh_arb_feedtab SYNTH_BLACKBOXES="jfh_arb_feed"` |
| `jfh_arb_feed`, one feed entry | large | 17,054 | 1,379 | 1,962.8 | +404.1 ps | `make synth UNIT=jfh_arb_feed VERILOG_TOP_PARAMS="FEED 0"` |
| `jfh_arb_linebuf`, one line buffer | large | 21,298 | 2,881 | 4,080.2 | +642.0 ps | `make synth UNIT=jfh_arb_linebuf` |
| `jfh_gapbuf_drain` with its issuer and emitter | large | 125,308 | 11,852 | 14,449.1 | +336.6 ps | `make synth UNIT=jfh_gapbuf_drain` |
| `jfh_gapbuf_write`, one write port | large | 10,656 | 1,995 | 1,490.5 | +1,000.5 ps | `make synth UNIT=jfh_gapbuf_write` |
| `jfh_gapbuf_link`, 16 readers | large | 5,932 | 61 | 9,422.9 | +243.7 ps | `make synth UNIT=jfh_gapbuf_link VERILOG_TOP_PARAMS="NREAD 16"` |
| `jfh_gapbuf_free`, 18 release sources | large | 3,110 | 151 | 9,156.8 | +599.9 ps | `make synth UNIT=jfh_gapbuf_free VERILOG_TOP_PARAMS="NSOURCES 18"` |
| `jfh_gapbuf_rsv`, 9 lanes and 9 release ports | large | 39,432 | 1,804 | 4,740.5 | +31.7 ps | `make synth UNIT=jfh_gapbuf_rsv VERILOG_TOP_PARAMS="NRELEASE 9"` |

`jfh_gapbuf` as a whole does not fit in the machine's 23 GB at the large
build, and `jfh_arb` as a whole stopped unfinished after 75 minutes there,
so both ran module by module at the large build. A module that the unit
instantiates with parameters takes them from `VERILOG_TOP_PARAMS`, and
`SYNTH_BLACKBOXES` leaves named modules as black boxes; such a run is
flattened, and OpenSTA treats the black boxes as unconstrained. The store
and the unit's own logic of `jfh_gapbuf` have no figures at the large
build.

## Layout

`make pnr` lays out every unit with the OpenROAD flow on ASAP7, one after
another, each from its configuration in `pnr/<unit>/config.mk` with the
shared settings of `pnr/common.mk` and the constraint file of the Synthesis
section. `jfh_top` has no logic besides its units and the reset
synchronizer wrapper, so it is laid out unit by unit. A unit passes when
every net is routed, the router leaves no DRC violation, no setup or hold
slack is negative at the slow (WC) or the fast (BC) corner, its synthesized
netlist leaves reset with every control output known when started from X in
Icarus, and its routed netlist passes one top-level test in place of its
RTL. `make pnr` prints each unit's figures and a summary line per unit, and
fails if any unit fails. It needs up to 22.3 GB (the detailed route of
`jfh_gapbuf`). The seven layouts below took about 7 hours of flow time
between them, run two or three at a time on 8 cores, and were not timed
one after another.

Five units are laid out at the small build, with `basic` as their gate
test. `jfh_arb` and `jfh_gapbuf` have about 487,000 and 326,000 cells at the
small build, past the 40,000 of the requirements, so they are laid out at
the layout build (`rtl/jfh_layout.f`), with `proof_dr2` as their gate test,
which cuts through, buffers, drains and declares a loss. `jfh_line_rx` is
laid out at its parameter defaults, which only line 0 has, so its netlist
stands in for line 0 alone. Every other netlist stands in for every
instance of its unit.

| unit | build | cells | area (um2) | utilisation | setup WC | setup BC | hold WC | hold BC | router DRC | flow time, peak memory | gate test |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `jfh_req_tx` | small | 3,629 | 468.7 | 43.8 % | +483.6 ps | +886.8 ps | +35.4 ps | +14.0 ps | 0 | 10 min, 2.5 GB | `basic` passed |
| `jfh_line_rx` | small | 7,776 | 962.6 | 43.9 % | +113.2 ps | +260.3 ps | +23.4 ps | +12.4 ps | 0 | 19 min, 4.3 GB | `basic` passed |
| `jfh_recover` | small | 20,830 | 2,334.1 | 28.9 % | +64.3 ps | +176.9 ps | +27.8 ps | +11.9 ps | 0 | 48 min, 7.6 GB | `basic` passed |
| `jfh_out` | small | 14,380 | 1,736.9 | 42.4 % | +58.7 ps | +295.1 ps | +18.0 ps | +10.4 ps | 0 | 28 min, 5.0 GB | `basic` passed |
| `jfh_csr` | small | 30,772 | 4,049.2 | 40.7 % | +206.1 ps | +422.4 ps | +4.0 ps | +2.3 ps | 0 | 54 min, 11.1 GB | `basic` passed |
| `jfh_arb` | layout | 48,747 | 7,327.0 | 41.7 % | +52.4 ps | +302.5 ps | +20.6 ps | +4.4 ps | 0 | 116 min, 15.2 GB | `proof_dr2` passed |
| `jfh_gapbuf` | layout | 77,194 | 16,484.9 | 66.5 % | +0.8 ps | +239.8 ps | +44.2 ps | +7.5 ps | 0 | 131 min, 22.3 GB | `proof_dr2` passed |

Every figure was printed by `make pnr UNIT=<unit>`, and every layout routes
every net. Every unit was laid out on this release, two or three units at a
time on 8 cores, which sets their flow times. The five gate tests of
`make gate` were not run on these netlists.

The detailed router keeps the routing grid of about a quarter of the die in
memory at once, about 0.8 MB per um2 of die up to M7. `jfh_gapbuf` at 40 %
utilisation was killed for memory in its first routing iteration twice, so
it is laid out at 65 % utilisation and routed up to M6 (its global route had
put 0.8 % of its demand on M7). The flow repairs hold at both corners after
clock tree synthesis and again after global routing, on estimated
parasitics. Repaired to no margin, the routed `jfh_gapbuf` missed hold at BC
by 12.4 ps from the store's write data register (`bank_wdata_s1_q`) into the
`wd_in` pin of its `fakeram7_256x256` macro, whose library hold time is
50 ps at both corners, so the unit repairs hold to a 25 ps margin. Its worst
setup path at WC, with +0.8 ps, runs from the emitter's read pointer to
`gb_out_word`. `jfh_csr` and `jfh_recover` have
about 5,000 ports each, so their dies are sized for their pins, with the
pins on two metal layers each way. The `jfh_recover` layout repairs hold to
a 10 ps margin.

The gate testbench builds the flip-flops of the netlist from the
platform's Liberty functions, because Verilator updates the platform's
flop primitives with blocking assignments and in a large netlist ordered a
flop ahead of the flop that samples its output. With those primitives the
`jfh_arb` netlist failed `proof_dr2` and `proof_switch`, with buffered
frames never leaving the line buffers, while the RTL passed.

## Known issues

Tests that fail are kept in the suite. `dv/known_failures.txt` names each
one with its reason, and `make test` reports them on their own line without
failing.

- Drain target. The limit of 2 idle cycles between drained records is
  missed at the top level in `drain` (4 cycles), `drain_trim` and
  `drain_backlog` (3 cycles each), and in the unit stress test
  `gapbuf_dr12` (5 cycles, every port at minimum frames). In each case an
  in-order frame commits just ahead of the drain and reaches the port 23 or
  24 cycles after its tlast, against 20 at best, because a frame that
  commits reaches the drain channel about 8 cycles after its commit (action
  and pick registers, bank read, merger, emitter and any bank wait).
  Without a backlog the merger cannot run ahead of the emitter, so the end
  of one feed's stream, the load of the next and its first decision show at
  the output. The measure counts idle cycles from 20 cycles after a
  record's frame ended at the ingress. In `proof_switch`, with two feeds each with a two-message hole and one
  response per hole,
  feed 1's first record leaves 4 idle cycles after feed 0's END and 22
  cycles after its own frame's tlast, so 2 of the 4 cycles count.
  Meeting the target needs a shorter path from a commit or a stream switch
  to the drain channel, which has not been tried.
- `refuse_gap_stall` fails on two open points of the interface
  specification. It does not define when the pair's output is idle. The
  design counts it as idle while the output unit can take a record, so a
  refused frame that waited for its hole's GAP is cut through behind that
  GAP while the application holds `app_fh_tready` low, and nothing is lost
  (review row RR-2). The test takes a held GAP for an output that is not
  idle and expects the frame refused and counted. And while the output is
  held, a feed keeps at most its two kept holes declared, with one GAP on
  its way, so later refused frames open no hole and their ranges leave in
  one GAP record (`FEED_GAPS` and `FEED_LOST` 6 where the specification
  gives 15). One GAP per refused frame would need storage that grows with
  the length of the stall. Both points need the owner's decision.
- At a disable, a frame deferred by decision step 2 whose word 7 came
  before the disable is dropped, while a later frame of the same line that
  saw the old enable is delivered, so a range that arrived good can leave
  as a GAP record (review row RR-8). The design follows the present rule,
  and `disable_deferred_top` checks it.
- A refused frame that waits for its hole's GAP waits as long as that GAP
  cannot enter the output unit, and its line's later frames wait behind it
  (found by reasoning, no test). A refused frame decided in the few cycles
  in which both kept holes are declared but not yet removed opens no hole,
  where the reference model would open one (found by reasoning; no seed of
  the random mix reached it).
- The register reference bounds `FEED_STATUS.BUSY` after a disable for a
  frame that was going to the buffer and ends bad only while no other
  feed's frames go to the buffer or leave it (28 cycles from its tlast in
  `review_hb2`). Its pages share the buffer's one page return per cycle with
  those of other feeds, so other traffic can lengthen the wait, and no
  figure for that case is given or measured (found by reasoning).
- A frame that waited for a lock holder's END and then for the SES record
  of that session change is decided again with the enable of the lock
  holder's END, so a disable whose access phase falls between that END and
  the SES handover lets it be cut through (`review_hb4`, design review HB-4).
  The reference model accepts the same order, so only the test's explicit
  record list catches it.
- The enable a frame sees is that of its word 7, or for a frame deferred
  by decision step 2 that of the tlast of the frame it waits for. A frame
  queued behind a deferred frame of its own line keeps its word-7 enable,
  and when two lock holders of one feed end around a disable, a deferred
  frame can be decided against the later END and dropped. A disable of one
  feed waits for the undecided headers of every feed in each line buffer,
  which is bounded but can lengthen another feed's busy time.
- The check of a deferred frame's order accepts any later frame of another
  line up to the deferred frame's own line's next header of the feed,
  because the interface specification leaves that order free without a
  time bound. It sums the difference of each such pair per line, and per
  feed for the holes that either order opens and fills (`FEED_GAPS` and
  `FEED_RECOVERED`), which is an upper bound and not an exact check.
- The arrival order between the recovery lane and a pair lane holds for
  headers of one feed that are ready to be decided in the same cycle, and
  for stamps less than 256 cycles apart. A recovery header that waits
  behind its own line's decision in flight or a header fetch can still be
  passed by a later live header of its feed, and the reverse.
- The drain point D moves when a record is handed to `jfh_out`, before it
  appears at the output port, and the reference model follows the port. In
  `edge_storm` and the fault tests with holes past the FIFO the line and
  feed counters are therefore checked within the difference that the
  interface specification allows for that lead, not exactly.
- The reference model reads the flags of a frame that ends before its flags
  arrived as all ones, so it would expect an END with the end-of-session
  bit set where the design gives 0. Such frames end by word 7 and leave no
  record, so the difference does not show in any test.
- The whole large build has no timing figure from this release. Its
  synthesis did not fit beside the layouts on this machine and was stopped,
  so `make synth` at its default (`jfh_top`, large) was not run here. The
  whole small build meets 390.625 MHz in synthesis, and so does `jfh_arb`
  alone at the small build (+7.0 ps). Under the earlier constraints pair
  lane 7 alone at the large build missed by 177.3 ps from `rx_arb_hdr` into
  the decision's serial compares (`cmp_s2_q`). Release 1.0 is not named,
  because the requirements' release sign-off asks for the full-size design
  synthesized and timed.
- At the proof build's 8-bit sequence, F_fill stays at the end of the last
  kept hole to close while holes are not kept and the backlog never empties.
  Once D has drained 128 sequences past it, F = max(F_fill, D) compares the
  two across half the sequence space and falls back to F_fill, and later
  frames of both lines are dropped as duplicates without a GAP record
  (review row HC-4, found by reasoning). The directed proof-build test
  `proof_review_hc4` passes, so either its stimulus does not reach that
  state or the reasoning does not hold. The 64-bit builds would need D to
  run 2^63 sequences past F_fill. Moving F_fill to D whenever D passes it
  would mend it, and has not been made.
- The proofs of properties 1 to 3 are bounded (15 steps with free traffic,
  70 steps through a full gap life, 16 steps in `jfh_gapbuf`). No
  k-induction closes: in `jfh_gapbuf` the step fails at k = 4 on the streams
  of a drain (`a_stream_list`), and at the top on `a_commit_next`, whose
  monitor is not yet tied to the frontier and drain point of each feed, and
  within a frame on `a_walk_count` of the output walker.
- The Murphi models do not contain the enable and pair that a frame sees at
  its word 7, the wait of a refused frame for its hole's GAP, the wait
  behind an SES record, or the two-hole limit of declared holes, which the
  interface specification gained after the models were extended. One
  counterexample of the models is open (Protocol models, case 14): a fill
  of a hole past the hole FIFO moves F, so a later copy of a buffered range
  is accepted and skipped where the interface specification counts it as
  a duplicate; only `LINE_DUPLICATES` differs. The rules of this release
  were reviewed (design review, RR-1 to RR-11), but the fixes made for that
  review's rows were not reviewed again.
- Mutant M08 (`||` to `&&` in the lock-overlap test of `jfh_arb_decide`)
  survives every top-level test that was tried. Only the unit test
  `arb_response_under_fill` kills it, which is its catching test. M05
  (`jfh_out_walk`) and M20 (`jfh_gapbuf_link`) are waived with their reasons
  in `dv/mutants/waived.tsv`.
- `jfh_arb` keeps its feed table in flops, about 43,300 bits at the large
  build, because every feed's state is read in parallel by the lanes'
  decision stages and the feed view, so no part of it is a storage array
  that a 1R1W macro could hold. Line buffers and frame header queues are in
  RAM.
