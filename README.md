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
                                         | hole events, loss handshake      ^ loss and close events
                                         +--> jfh_recover -------+          |
                                                 |               +----------+ (through jfh_arb)
                                                 +--> jfh_req_tx --> recovery TX
 APB <--> jfh_csr: configuration to every unit, counters from every unit
```

## Features

- 64-bit AXI4-Stream ingress per line with an FCS flag, Ethernet with one
  optional 802.1Q tag, IPv4 with header checksum, UDP, and the feed framing
  (session, sequence, count, flags, length-prefixed messages).
- Feed matching by group and port per pair, and by port range on the
  recovery line.
- First-arrival arbitration per message range with a speculative copy of the
  losing line, replayed when the winner ends with a bad FCS or framing.
- Message-level trimming of overlapping and straddling frames.
- A paged gap buffer of 4,096 pages of 256 bytes on fakeram7_256x256
  macros, per-feed quotas with a reserved floor, and an in-order drain.
- Gap detection with a hold time, coalesced and rate-limited retransmission
  requests with retries, loss declaration with GAP records, session changes
  with SES records.
- One 64-bit AXI4-Stream record stream per pair with a packed sideband (MSG,
  END, GAP, SES).
- APB4 registers with 48-bit counters per line and per feed, and a C register
  header in `include/jfh_regs.h`.

Builds: large (16 lines, 32 feeds, 1 MiB), small (4 lines, 8 feeds,
256 KiB) and proof (2 lines, 2 feeds, 8 pages, 8-bit sequence), selected by
the file lists `rtl/jfh_large.f`, `rtl/jfh_small.f` and `rtl/jfh_proof.f`.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, records, feed rules, requests, events that meet |
| `doc/registers.rst` | register map |
| `doc/microarchitecture.rst` | units and the channels between them |
| `doc/gapbuf.rst` | gap buffer organization and waits |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/verification.rst` | testbench, reference model and test plan |
| `doc/models.rst` | Murphi protocol models |
| `doc/formal.rst` | SymbiYosys proofs |

## Build and test

The tools are those of the OpenROAD flow image: Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, Verible, rumur, and Python with scapy;
tshark checks request checksums. `.ci/run` installs scapy and tshark.

The test command, which CI runs through `.ci/run`, is

    make ci

It runs `make lint`, `make elab`, `make formal` and `make test` side by side
and closes with the test summary.

| target | what it runs |
|---|---|
| `make lint` | Verible format check, Verilator `-Wall` and slang on the large and small builds |
| `make elab` | Yosys on the large, small and proof builds: no latch, loop, undriven or multiply driven net |
| `make test` | register header check, unit testbenches of `jfh_gapbuf` and `jfh_arb`, top-level suite; ends with a line `N passed, N failed` |
| `make formal` | SymbiYosys proofs at the proof build |
| `make mutants` | the mutant table against its catching tests (not yet run) |
| `make model` | the Murphi models (outside CI, about 11 minutes) |
| `make synth` | Yosys and OpenSTA on the large build at the slow corner, or one unit with `UNIT=<module>` |

## Measured results

All figures come from the runs named, at the commit that this README
belongs to.

| target | requirement | measured | make target, test |
|---|---|---|---|
| cut-through latency, untagged in-order frames, idle output | within 6 cycles of ingress word 7 | 6 cycles, maximum over 40 frames | `make test`, `latency` |
| throughput, both lines of every pair at full rate, 96-byte frames, large build | nothing lost, output keeps up | 3,840 frames and 10,945 output beats in 6,485 cycles, nothing buffered or lost | `make test`, `throughput` |
| request latency | within 32 cycles of the revealing frame's tlast | 11 cycles, maximum over 6 gaps | `make test`, `reqlat` |
| drain | at most 2 idle cycles between drained records | 6 cycles (`drain`), 8 cycles (`buffer_alldrain`); missed | `make test` |

| proof at the proof build | mode | depth | make target |
|---|---|---|---|
| ordering and page ownership at the top (harness without the parsers and registers) | bounded | 14 | `make formal` |
| page ownership in `jfh_gapbuf` | bounded | 16 | `make formal` |
| gap progress in `jfh_recover` | bounded | 60 | `make formal` |

| Murphi model | states | result | make target |
|---|---|---|---|
| feed rules, heartbeat and session plan | 7,123,363 | passed | `make model` |
| feed rules, plan of single frames | 9,393,763 | passed | `make model` |
| feed table pipeline | 2,385 | passed | `make model` |

Synthesis of the whole large build ran out of memory (about 20 GB) in
technology mapping, so the units were synthesized one at a time with
`make synth UNIT=<module>` (Yosys with the slang front end, ASAP7, timed by
OpenSTA at the slow corner at 2.56 ns with 25 % input and output delays,
data pins only).

| unit | cells | worst setup slack |
|---|---|---|
| `jfh_line_rx` (one line) | 8,392 | +653 ps |
| `jfh_out` (one pair) | 13,247 | +313 ps |
| `jfh_req_tx` | 3,109 | +1,393 ps |
| `jfh_recover` | 103,451 | +602 ps |
| `jfh_csr` | 78,653 | +992 ps |
| `jfh_gapbuf`, `jfh_arb` | not measured | not measured |


## Known issues

Tests that fail are kept in the suite. `dv/known_failures.txt` names each
one with its reason, and `make test` reports them on their own line without
failing. In short:

- The drain target is missed: 6 idle cycles between drained records in
  `drain`, 8 in `buffer_alldrain` and 5 in the unit test `gapbuf_dr12`,
  against a limit of 2. Two designs of the drain were tried. The path from a
  frame's retirement to its header on the drain channel takes 6 cycles.
- Drained frames that are trimmed by the drain point pass their skipped
  messages at one word per cycle, so a trim over long messages adds idle
  cycles at the output.
- The bound checker property `a_drain_not_after_frontier` of `jfh_gapbuf`
  fires in `lost`, `heartlost`, `late`, `review_sr2`, `review_sr2lost`,
  `review_model_7` and `buffer_txstall`, although the record streams are
  correct. The cause is not found.
- `review_sr6`: with every frame of line A aborting at 1,514 bytes, line B's
  replayed copies overflow its line buffer and every second frame is lost
  to GAP records. Once the output is busy the feed runs buffered, and the
  pair's one buffer engine copies every aborted A frame in full, so it needs
  two frame times per frame. Closing an aborted frame after one word removes
  the loss but gives the write port short bad frames, which the arbiter's
  unit testbench does not accept yet, so that change is not in.
- `buffer_disable`: FEED_STATUS can show a disabled feed idle while some of
  its records are still to be delivered. A feed reconfigured and enabled in
  that window could receive them, so this is a data corruption risk.
- `review_model_3`: a feed enabled while its two lines straddle a session
  change adopts whichever session arrives first, and may then follow the
  older session and drop the newer one as stale. No rule that settles it is
  specified yet.
- FEED_GAPS does not count a hole that never entered the hole FIFO
  (`review_sr2`, `buffer_counters`), and a request held back by `tready`
  keeps the range it had when it was built (`buffer_txstall`).
- `buffer_quota`, `buffer_full` and the unit tests `arb_random_recovery_s1`
  to `_s3` disagree with their reference models on duplicate counts or on
  frames dropped for lack of pages. These are not triaged.
- An idle line drops its first frame after reset, because an ingress
  discards everything up to its first tlast after reset.
- Full-size synthesis runs out of memory on this machine, and `jfh_gapbuf`
  and `jfh_arb` have no synthesis figures. The `jfh_csr` figures
  come from the same steps run by hand. Layout has not been run, and the
  project has no layout target yet.
- `jfh_arb` keeps its header queues in flops (about 125,000 in the large
  build) instead of RAM macros.
- The mutant table is drawn (`dv/mutants/mutants.tsv`) but has not been run,
  so no catching test is recorded and `make mutants` is not part of CI.
  Coverage is not measured.
- The formal proofs are bounded, and the top-level ordering proof reaches a
  replay but not a fill or a GAP at its depth of 14.
