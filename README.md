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
  crossing are set together at the start of the second crossing after it.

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
the machine's cores (or `CI_JOBS`), and prints `N passed, N failed`. Verilator 5.052, slang,
Yosys 0.69 with SymbiYosys and the Bitwuzla and Yices solvers, Python 3, gcc and g++ are
needed. ccache, where installed, shares the
compiled C++ between the mutant builds.

These targets run outside CI:

| Target | What it does | Last run |
| --- | --- | --- |
| `make test-long` | the 10^6-crossing token test | commit 6ae0c4f (same figures as on 7c83cc5) |
| `make model` | the Murphi model (Rumur) | commit d1f7392 (the model has no RTL in it) |
| `make model-faults` | three copies of the Murphi model with deliberate test bugs, each of which must give a counterexample | commit c1a45ee (3 of 3 caught) |
| `make synth` | synthesis and timing of the whole block | commit 0824b44 (default size), 85d2712 (reduced size) |
| `make pnr` | layout of each unit at the reduced size | see the results below |
| `make gate` | the reduced netlist against the model in Verilator, and from X in Icarus | see the results below |

## Measured results

Each figure names the make target that measured it. The targets are the requirements' figures.
`make test`, `make coverage`, `make formal` and `make mutants` are from the CI run of commit
6ae0c4f (`.ci/run` in a fresh clone with an empty HOME). Later commits change documents, and
one replaces a counter of `tt_class` by the shared `tt_init_count` (lint, elaboration and 49 tests
run on it, not the whole of `make ci`).

| Target | Result | Measured by |
| --- | --- | --- |
| Command exactly 3 crossings (27 cycles) after aligned input | 1,021,289 of 1,021,289 slots in `make test` and 1,002,354 of 1,002,354 in the long run carry the aligned ID of crossing n-4, with `cmd_valid_o` low in every other cycle | `make test`, `make test-long` |
| Every valid response issued in order within 4(k+1) crossings | 31,960 responses in `make test`, the largest k 250 issued after 272 crossings (bound 1,004), smallest margin 0 crossings (k = 0), none after slot a+4+3k. 122,494 responses in the long run, smallest margin 0 crossings | `make test`, `make test-long` |
| Free plus outstanding tokens equal 4,096 after 10^6 random crossings with faults | 1,002,358 crossings, 429,771 Initiates, 12,822 stale tokens reclaimed, free plus allocated equal to 4,096 and FREE_COUNT equal to the model at all 21 checks | `make test-long` |
| Every injected 1- to 3-bit frame error detected, none fires a class | 14,234 corrupted frames injected per build, 14,234 counted, no Initiate in a corrupted crossing | `make test` (`crc`) |
| Tests | 95 top-level tests (default, small, narrow and wide builds) and 58 unit tests pass, each from a random initial state | `make test` |
| Registers and `irq_o` against the model | 166,086 of 181,114 APB reads compared with the model (92,569 of them live registers). The others are error reads, two latched high-word reads that `lumi_wide` checks itself, and the reads of `regmap`, which are checked for `pslverr_o` against the testbench's own decode of the register map. `irq_o` compared in 9,202,416 cycles | `make test` |
| Code coverage, target 90% of lines and branches | 100.0% of lines, 99.9% of branches | `make coverage` |
| Test-plan cover points | 30 of 30 hit | `make coverage` |
| Formal proofs | Token conservation and ownership (8 and 16 tokens) and response ordering proved unbounded by k-induction, and every cover reached | `make formal` |
| Mutants | 30 in the table (M04 and M23 left it with their lines, and M31 and M32 were drawn for them). 28 killed and 1 waived (M22). M19 is counted as equivalent from its resolution, proved with eqy by `scripts/mutants.py prove M19`, which `make mutants` does not rerun | `make mutants` |
| Protocol model | no error in 24,328 and 58,244 states | `make model` |
| Synthesis at 360 MHz, slow corner, before placement | 266,915 cells, 43 RAM macros, worst setup slack +1,019.4 ps (commit 0824b44) | `make synth` |
| Layout at the reduced size, every net routed, no router DRC violation, no negative setup slack at WC or hold slack at BC | `tt_prescale`, `tt_lumi`, `tt_regs`, `tt_cmd`, `tt_history` and `tt_link_rx` pass with 38,047, 24,361, 15,800, 17,951, 18,604 and 37,938 cells, 0 DRC violations, setup +535.3, +920.4, +768.3, +918.4, +661.5 and +710.4 ps at WC and hold +17.9, +15.2, +18.8, +4.3, +4.0 and +15.6 ps at BC. `tt_token` routes with 0 DRC violations and setup +450.3 ps at WC but misses hold at BC by 5.0 ps (35,514 cells). `tt_class` (earlier RTL) stopped in global route (see known issues) | `make pnr` |
| Netlist of the reduced block | `smoke`, `irq` (seed 1) and `live_reads` (seed 127) pass against the model (smoke: 2,694 slots, 323 records, 352 of 354 reads predicted), every control output is known in the 600 cycles after reset from X, and the flop models used in Verilator match the flow's in 100,000 random cycles (netlist of commit 85d2712, 127,638 cells, 15 macros, and with the same figures on that of 00b3dd1, before the `tt_class` change) | `make gate` |

The parameter ranges (4 to 16 channels, 16 to 64 classes, 256 to 4,096 tokens, depth 4 to 32)
are tested at their ends by the small, narrow and wide builds of `make test`. The synthesis and
layout results per unit are in ["Synthesis and timing"](doc/synthesis.rst), the verification
plan in ["Verification"](doc/verification.rst) and the coverage in
["Code coverage"](doc/coverage.rst).

## Known issues

- Layout: `make pnr` has passed for `tt_prescale`, `tt_lumi`, `tt_regs`, `tt_cmd`, `tt_history` and
  `tt_link_rx`.
  `tt_token` routes with no DRC violation and meets setup, but misses hold at BC by 5.0 ps on one
  path into its state RAM macro, after detailed route took 30.0 ps of the 25 ps hold margin
  ("Synthesis and timing", section "Layout results"). This is its first finished run.
- The flow times the ports from a register of the unit's own clock tree after clock-tree
  synthesis and pads hold to 25 ps with no buffer limit ("Synthesis and timing", section "Clock
  tree and hold repair"). Detailed route took 6.2 to 9.8 ps of that margin in `tt_regs`,
  `tt_lumi` and `tt_prescale`, but 20.7 ps in `tt_cmd`, 20.6 ps in `tt_history` and 30.0 ps in
  `tt_token`. The margin
  costs cells: `tt_prescale` grew from 25,891 to 38,047 cells with 11,960 hold buffers, close to
  the 40,000-cell limit, and `tt_token` from 23,669 to 35,514.
- `tt_class` failed in three runs of its earlier RTL (16,496 cells, 10 macros): twice in
  clock-tree synthesis at the flow's buffer limit, and once, with the present flow, in global
  route with 104 overflows, which lay in two 4 µm channels between macro pin edges. Its RTL now
  shares the lane RAMs and keeps the glitch counts and snapshots in one RAM (12,601 cells and 3
  macros in `make synth SYNTH_TOP=tt_class TT_SIZE=reduced`), with a wider macro halo. A layout
  of that RTL passed clock-tree synthesis and global route with no overflow (19,183 cells, hold
  +25.0 ps at BC before detailed route), but did not finish detailed route, so `make pnr` has no
  result for it.
- At gate level the hot and stuck bits of `IRQ_STATUS` are checked only while clear, because only
  `rates` raises them. The Verilator runs of `make gate` use behavioural models of the two flop
  cells in place of the flow's, which let a flop take another flop's new value at the same edge
  in Verilator 5.052. `gate-cells` checks them against the flow's models in Icarus.
- `.ci/run` took 48 minutes in a fresh clone of commit 6ae0c4f, above the 30-minute aim of
  `make ci`, while two layouts ran on the same 8 cores. `make test` took 21 minutes and
  `make coverage` 16 of it, side by side. It has not been timed on a quiet machine.
- M22 (reverse rotation of the return arbiter) is waived in `dv/mutants/resolutions.tsv`, because
  the specification leaves the rotation free. The round-robin limit that `return_arbiter` checks
  holds for either rotation, so it does not kill M22 either.
- A `LUMI_SWAP_AT` write issued while the luminosity scrub runs holds `pready_o` low, and with it
  the APB bus, until the scrub ends: about 8,200 cycles (23 µs) in `lumi_scrub_read`. The
  specification allows it, but software sees the stall.
- The other weaknesses of the tests are listed in "Verification", section "Known weaknesses".
  Among them, no 48-bit event counter passes 2^32 (a luminosity bin does, in `lumi_wide`), so
  their high words are read as zero only, and no page-0 read completes in phases 0 and 1 of a
  crossing, so the `STATUS` running and pending edges are read in phase 8 before and phase 2
  after them.
- The token proofs run at pools of 8 and 16 tokens, below the build range, through
  `TT_N_TOKENS`, because the ownership invariant grows with the square of the pool. Their
  concurrent SVA versions (`formal/*_sva.sv`) run in every top-level test and in the `tt_token`
  unit tests at the build sizes.
- The Murphi model checks the crossing-level order of events, not the cycle-level schedule of the
  token state RAM.
- The cycle timing of the live registers and of `irq_o` is checked against the C model alone. The
  phase tables by which `tt_regs` assigns each fault to its crossing are derived by hand from the
  source pipelines and guarded by the assertion `fault_in_known_phase`.
- Verilator 5.052 gives every word of an array one shared random start value. `tt_ram_sp` draws
  its own value for each word in simulation, but the fakeram models used by `make gate` and the
  unreset slot arrays of `tt_link_channel` still start with one value per array. A word left out
  of an initialisation pass is caught only when its random value shows. A luminosity bin whose
  epoch bit differs from its table's reads as zero, so about half the seeds miss such a bin.
- The block is larger than the design review expected (fault R9): 127,638 cells at the reduced
  size against an estimate of 60,000 to 70,000 (`make synth TT_SIZE=reduced`), and 266,915 at
  the default size (`make synth`). Most of them are in flop counters with snapshot copies and in
  the per-bit rate monitors.
