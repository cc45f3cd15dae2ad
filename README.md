# Tattler-TCU

Tattler-TCU is the level-0 trigger control unit of a central trigger ASIC. It aligns 16 trigger
input channels, evaluates 64 prescaled trigger classes and a minimum-bias generator, manages a
pool of 4,096 event tokens, and issues exactly one 64-bit command word every bunch crossing, three
crossings after the crossing's aligned input. It follows the Level-0 trigger control unit of
"Trigger Level 0 Architecture: TCU and DSM Boards" (section 3) and uses its command encodings.

The block is written in SystemVerilog for ASAP7 at 360 MHz, with one clock and a bunch-crossing
strobe every ninth cycle.

## Block diagram

```
 link_frame_i ──► tt_link_rx ──► tt_class ──► tt_prescale ─┐
 (16 x 44 bit)    CRC, ring of   64 classes,   prescale,     │
                  slots, masks,  busy filter,  counters      ▼
                  rate monitors  minimum bias             tt_cmd ──────────► cmd_word_o
 busy_i ──────────────────────────┘   │                   decision,          cmd_valid_o
                                      │                   deadtime,
 lumi_i, polarization_i ──► tt_lumi ◄─┘                   response FIFO ◄─── s_axis_resp
                            tables, input counters          │   ▲
                                                            ▼   │
 s_axis_ret_l1/l2/daq ──────────────────────────────────► tt_token
                                                          free list, state,
                                                          age scan
                                               tt_history ◄──┘
                                               record queue ─────────────► m_axis_tt
 APB4 ──► tt_regs (timebase, shadow configuration, requests, IRQ) ──► every unit ──► irq_o
```

## Features

- CRC-16 check of every frame, alignment on crossing ID in a ring of up to 32 slots preloaded
  with placeholders, slip and missing-frame detection, no-fire substitution, and a cleared
  channel-valid bit for every invalid channel.
- Per-bit rate monitors over 65,536-crossing windows with hot, stuck-at-one and stuck-at-zero
  flags and automatic masks. A class that reads a masked bit or an invalid channel never fires.
- 64 mask-and-value classes evaluated eight per cycle from double-banked lane RAMs, with
  required-idle partitions, a busy glitch filter and a 24-bit minimum-bias generator.
- 24-bit prescalers, 48-bit raw and accepted counters with atomic snapshots.
- Action table of Initiate or Ignore entries, deadtime (minimum gap, two leaky buckets, no four
  Initiates in a row, no three while a response waits) with a counter per veto cause.
- 4,096 tokens with a free list and per-token state, three return ports and a reclaim register,
  duplicate and unknown returns rejected and counted, release markers that keep a returned token
  allocated until its queued responses are issued, and an age scan with a stale-token FIFO.
- 256-entry response FIFO, responses issued in order on crossings without a trigger.
- Trigger-type records with past and future interaction flags (windows of 0 to 2,047 crossings)
  on a 128-bit AXI4-Stream, never dropped.
- 4,096-bin luminosity tables with a forwarding read-modify-write pipeline, ping-pong readout and
  a scrub of stale bins, and per-class input counters.
- APB4 register port, shadowed run configuration applied at a programmed crossing, snapshots,
  pointer reset and crossing-ID load at programmed crossings, sticky fault bits and an interrupt.
    Live counts change only at crossing boundaries, and the sticky bits of the events of one
  crossing are set together at the start of the second crossing after it. No access waits longer
  than 64 crossings, and the longest wait of every kind of access is specified.

The ports, timing, formats, register map and every rule that verification needs are in the
["Tattler-TCU interface specification"](doc/interface.rst). The software register header is
[sw/include/tt_regs.h](sw/include/tt_regs.h).

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL and the file list `tattler_tcu.f` |
| `dv/tb/` | top-level testbench, against the C reference model over DPI-C |
| `dv/model/` | C reference model and its self-test |
| `dv/unit/` | unit testbenches of `tt_token` and `tt_link_rx`, with their shared helpers |
| `dv/gate/` | testbench of the netlist started from X |
| `dv/coverage/` | test-plan cover points, coverage exclusions and known shortfalls |
| `dv/mutants/` | mutant table and resolutions |
| `dv/tests/` | list of known failing tests (empty) |
| `dv/macros/` | simulation models of the ASAP7 RAM macro ports |
| `formal/` | SymbiYosys proofs and their concurrent SVA versions |
| `model/` | Murphi model of the token and response ordering |
| `doc/` | specification and design notes |
| `syn/` | OpenROAD flow configuration, constraints and report scripts |
| `sw/include/` | register header |

## Running

The test command, which CI runs, is:

    $ make ci

It runs `make lint` (Verilator `-Wall` and slang), `make elab` (Yosys: no latch, loop, undriven
or multiply driven net), `make model-selftest`, `make test` (unit and top-level tests at the
default size and at the ends of the parameter ranges, every one from a random initial state),
`make coverage`, `make formal` and `make mutants` (one make per mutant), side by side within
the machine's cores (or `CI_JOBS`), and prints `N passed, N failed`. The simulators of
`make test` carry Verilator's line and cover-property points, and every test that passes leaves
its coverage data in the build folder. `make coverage` merges that data and checks it against the
targets, so it runs after `make test` in the same `BUILD` and fails when a test has no data or
its data is older than its simulator. The tests and the proofs start first, then the mutants,
costliest first. Verilator 5.052, slang, Yosys 0.69 with SymbiYosys and the Bitwuzla and Yices
solvers, Python 3, gcc and g++ are needed. ccache, where installed, shares the compiled C++
between the mutant builds.

These targets run outside CI:

| Target | What it does | Last run |
| --- | --- | --- |
| `make test-long` | the 10^6-crossing token test | commit eee0efd |
| `make model` | the Murphi model (Rumur, Debian package `rumur`) | commit eee0efd (the model has no RTL in it) |
| `make model-faults` | three copies of the Murphi model with deliberate test bugs, each of which must give a counterexample | commit c1a45ee (3 of 3 caught) |
| `make synth` | synthesis and timing of the whole block | commit eee0efd (default size), eee0efd (reduced size) |
| `make pnr` | layout of each unit at the reduced size | see the results below |
| `make gate` | the reduced netlist against the model in Verilator, and from X in Icarus | see the results below |

## Measured results

Each figure names the make target that measured it. The targets are the requirements' figures.
`make test`, `make coverage`, `make formal` and `make mutants` are from `.ci/run` in a fresh clone
of commit 3927b9a with an empty HOME on the quiet 8-core machine (231 checks passed, none failed,
in 17 min 1 s against the 30-minute aim).

| Target | Result | Measured by |
| --- | --- | --- |
| Command exactly 3 crossings (27 cycles) after aligned input | 1,075,763 of 1,075,763 slots in `make test` and 1,002,378 of 1,002,378 in the long run carry the aligned ID of crossing n-4, with `cmd_valid_o` low in every other cycle | `make test`, `make test-long` |
| Every valid response issued in order within 4(k+1) crossings | 32,372 responses in `make test`, the largest k 250 issued after 272 crossings (bound 1,004), smallest margin 0 crossings (k = 0), none after slot a+4+3k. 122,187 responses checked in the long run, smallest margin 0 crossings | `make test`, `make test-long` |
| Free plus outstanding tokens equal 4,096 after 10^6 random crossings with faults | 1,002,383 crossings, 429,652 Initiates, 12,859 stale tokens reclaimed, free plus allocated equal to 4,096 and FREE_COUNT equal to the model at all 21 checks | `make test-long` |
| Every injected 1- to 3-bit frame error detected, none fires a class | 14,234 corrupted frames injected per build, 14,234 counted, no Initiate in a corrupted crossing | `make test` (`crc`) |
| Tests | 99 top-level tests (default, small, narrow and wide builds) and 58 unit tests pass, each from a random initial state | `make test` |
| Registers and `irq_o` against the model | 177,797 of 193,777 APB reads compared with the model (101,486 of them live registers). The others are error reads, latched high-word reads that `lumi_wide` checks itself, and the reads of `regmap`, which are checked for `pslverr_o` against the testbench's own decode of the register map. `irq_o` compared in 9,693,773 cycles | `make test` |
| No APB access waits longer than 64 crossings | 250,771 accesses checked against the bound of their kind, the longest 226 cycles (`ROW_WRITE` during a swap), 936 token and luminosity accesses refused before crossing 1024 | `make test` |
| CI within 30 minutes | 231 checks passed in 17 min 1 s on the quiet 8-core machine | `make ci` |
| Code coverage, target 90% of lines and branches | 100.0% of lines, 99.9% of branches | `make coverage` |
| Test-plan cover points | 33 of 33 hit | `make coverage` |
| Formal proofs | Token conservation and ownership (8 and 16 tokens) and response ordering proved unbounded by k-induction, and every cover reached | `make formal` |
| Mutants | 30 in the table. 28 killed and 1 waived (M22). M19 is counted as equivalent from its resolution, proved with eqy by `scripts/mutants.py prove M19`, which `make mutants` does not rerun | `make mutants` |
| Protocol model | no error in 24,328 and 58,244 states | `make model` |
| Synthesis at 360 MHz, slow corner, before placement | 264,263 cells, 42 RAM macros, worst setup slack +1,101.7 ps at the default size; 129,881 cells, 15 macros, +1,026.9 ps at the reduced size | `make synth` |
| Layout at the reduced size, every net routed, no router DRC violation, no negative setup slack at WC or hold slack at BC, at most 40,000 cells | `tt_class`, `tt_cmd`, `tt_history`, `tt_link_rx`, `tt_lumi`, `tt_prescale`, `tt_regs`, `tt_token` pass with the present flow: 16,510, 14,612, 15,735, 32,284, 21,843, 31,721, 13,946, 30,214 standard cells, setup +761.0, +920.3, +668.9, +716.0, +964.4, +559.3, +755.5, +456.1 ps at WC and hold +33.2, +21.0, +17.1, +28.4, +32.2, +35.9, +34.5, +15.3 ps at BC, 0 DRC violations, every net routed. | `make pnr` |
| Netlist of the reduced block | `smoke`, `irq` (seed 1) and `live_reads` (seed 127) pass against the model (smoke: 2,694 slots, 323 records, 352 of 354 reads predicted), every control output is known in the 600 cycles after reset from X, and the flop models used in Verilator match the flow's in 100,000 random cycles (netlist of commit eee0efd) | `make gate` |

The parameter ranges (4 to 16 channels, 16 to 64 classes, 256 to 4,096 tokens, depth 4 to 32)
are tested at their ends by the small, narrow and wide builds of `make test`. The synthesis and
layout results per unit are in ["Synthesis and timing"](doc/synthesis.rst), the verification
plan in ["Verification"](doc/verification.rst) and the coverage in
["Code coverage"](doc/coverage.rst).

## Known issues

- The block is larger than the design review expected: 129,881 cells at the reduced size against
  the estimate of 60,000 to 70,000 of fault R9 (`make synth TT_SIZE=reduced`), mostly in flop
  counters with snapshot copies and in the per-bit rate monitors, so the units are laid out one by
  one ("Synthesis and timing", section "Known limits").

- M22 (reverse rotation of the return arbiter) is waived, because the specification leaves the
  rotation free. M19 is counted as equivalent from its eqy proof, which `make mutants` does not
  rerun ("Verification", section "Mutants").
- The wait bounds of `RECLAIM` and of the luminosity scrub rest on an analysis of the RTL and on
  simulation assertions, not on a proof ("Verification", section "Known weaknesses").
- One branch arm of `tt_token`, the fall-through of the state RAM schedule, cannot be reached and
  is not excluded, because exclusions keep whole lines ("Code coverage", section "Uncovered
  code").
- The token proofs run at pools of 8 and 16 tokens, below the build range, because the ownership
  invariant grows with the square of the pool. Their SVA versions run at the build sizes. No run of
  `formal/run.py --faults` is recorded ("Verification", section "Known weaknesses").
- The Murphi model checks the crossing-level order of events, not the cycle-level schedule of the
  token state RAM ("Protocol model", section "What it leaves out").
- At gate level the hot and stuck bits of `IRQ_STATUS` are checked only while clear, because only
  `rates` raises them and `make gate` does not run it.
- The other weaknesses of the tests, among them rules that the model implements but no test
  reaches and counters whose high words are read as zero only, are listed in "Verification",
  section "Known weaknesses".
