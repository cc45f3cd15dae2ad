# Tattler-TCU and Tattler-CALO

This repository holds two blocks of a central trigger ASIC, each usable alone with its own top,
file list, specification, register header, reference model and tests. Both are written in
SystemVerilog for ASAP7 at 360 MHz, with one clock and a bunch-crossing strobe every ninth cycle,
and share one Makefile, one CI and the modules that fit both by parameter (RAM wrapper, phase
copy, initialisation counter, CRC and assertion macros).

- Tattler-TCU (`tattler_tcu`, `rtl/tattler_tcu.f`) is the level-0 trigger control unit. It aligns
  16 trigger input channels, evaluates 64 prescaled trigger classes and a minimum-bias generator,
  manages a pool of 4,096 event tokens, and issues exactly one 64-bit command word every bunch
  crossing, three crossings after the crossing's aligned input. It follows the Level-0 trigger
  control unit of "Trigger Level 0 Architecture: TCU and DSM Boards" (section 3) and uses its
  command encodings. This is version 1.1, and its `ID` register reads 0x54540101.
- Tattler-CALO (`tattler_calo`, `rtl/tattler_calo.f`) is the calorimeter clustering and jet
  trigger that feeds Tattler-TCU's link inputs. It is described in its own section below.

## Tattler-TCU block diagram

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
 APB4 ◄─► tt_regs (timebase, shadow configuration, requests) ◄─► every unit
          tt_regs_irq (sticky fault bits) ──────────────────────────────────► irq_o
```

## Tattler-TCU features

- CRC-16 check of every frame, alignment on crossing ID in a ring of up to 32 slots preloaded
  with placeholders, slip and missing-frame detection, no-fire substitution, and a cleared
  channel-valid bit for every invalid channel.
- Per-bit rate monitors over 65,536-crossing windows with hot, stuck-at-one and stuck-at-zero
  flags and automatic masks. A class that reads a masked bit or an invalid channel never fires.
- 64 mask-and-value classes evaluated in rows of eight from double-banked lane RAMs, with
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
  crossing are set together at the start of the second crossing after it. The longest wait of
  every kind of access is specified, and none is longer than 64 crossings.

The ports, timing, formats, register map and every rule that verification needs are in the
["Tattler-TCU interface specification"](doc/interface.rst). The software register header is
[sw/include/tt_regs.h](sw/include/tt_regs.h).

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL of both blocks (`tt_calo_*` and `tattler_calo` are Tattler-CALO's) and the file lists `tattler_tcu.f` and `tattler_calo.f` |
| `dv/tb/` | Tattler-TCU top-level testbench, against the C reference model over DPI-C |
| `dv/model/` | Tattler-TCU C reference model and its self-test |
| `dv/calo/` | Tattler-CALO testbench, C reference model, unit testbench of `tt_calo_cluster`, cover points and known issues |
| `dv/unit/` | unit testbenches of `tt_token` and `tt_link_rx`, with their shared helpers |
| `dv/gate/` | testbench of the netlist started from X, and Verilator models of the two flop cells with their check against the flow's |
| `dv/coverage/` | test-plan cover points, coverage exclusions and known shortfalls |
| `dv/mutants/` | mutant table and resolutions |
| `dv/tests/` | list of known failing tests (empty) |
| `dv/macros/` | simulation models of the ASAP7 RAM macro ports |
| `formal/` | SymbiYosys proofs and their concurrent SVA versions |
| `model/` | Murphi model of the token and response ordering |
| `doc/` | specification and design notes |
| `syn/` | OpenROAD flow configuration, constraints and report scripts |
| `sw/include/` | register headers `tt_regs.h` (Tattler-TCU) and `tt_calo_regs.h` (Tattler-CALO) |
| `scripts/` | CI steps, coverage, mutant and protocol-model scripts |
| `.ci/` | `run`, the CI entry point |

## Running

The test command, which CI runs, is:

    $ make ci

It runs, for both blocks, `make lint` (Verilator `-Wall` and slang, Tattler-CALO at three
sizes), `make elab` (Yosys: no latch, loop, undriven or multiply driven net), `make
model-selftest` (both C models), `make test` (unit and top-level tests at the default size, at the
ends of the parameter ranges and at one size inside them, every one from a random initial state),
`make coverage` (each block on its own data), `make formal` (Tattler-TCU's proofs) and
`make mutants` (one make per mutant, 30 rows for each block), side by side within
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
| `make test-long` | the 10^6-crossing token test | commit 3cc039a (7 min 7 s) |
| `make model` | the Murphi model (Rumur, Debian package `rumur`) | commit 9bda43b |
| `make model-faults` | three copies of the Murphi model with deliberate test bugs, each of which must give a counterexample | commit 9bda43b (3 of 3 caught) |
| `make formal-faults` | seven copies of the RTL with deliberate test bugs, each of which must fail a proof with a trace from reset | commit 18a89df (7 of 7 caught) |
| `make synth` | synthesis and timing of Tattler-TCU (`SYNTH_TOP=tattler_calo` for Tattler-CALO) | Tattler-TCU: commit 2fa5e24 (both sizes). Tattler-CALO: commit ae05e96 (both sizes) |
| `make pnr` | layout of each Tattler-TCU unit at the reduced size | see "Synthesis and timing", section "Layout results" |
| `make gate` | the reduced netlist against the model in Verilator, and from X in Icarus | commit 2fa5e24 |

## Tattler-TCU measured results

Each figure names the make target that measured it, and the targets are the figures of the block's
requirements. `make test`, `make coverage`, `make formal` and `make mutants` are from `.ci/run` in
a fresh clone of commit 3cc039a with an empty HOME and four jobs, which ran both blocks and passed
537 checks with none failed. The other targets ran on the commits given in the table above.

| Target | Result | Measured by |
| --- | --- | --- |
| Command exactly 3 crossings (27 cycles) after aligned input | 2,230,297 of 2,230,297 slots in `make test` and 1,002,378 of 1,002,378 in the long run carry the aligned ID of crossing n-4, with `cmd_valid_o` low in every other cycle and high through the wrap of the crossing number (`xnum_wrap`) | `make test`, `make test-long` |
| Every valid response issued in order within 4(k+1) crossings | 59,350 responses in `make test`, the largest k 250 issued after 517 crossings (bound 1,004), smallest margin 0 crossings (k = 0), none after slot a+4+3k. 122,187 responses checked in the long run, smallest margin 0 crossings | `make test`, `make test-long` |
| Free plus outstanding tokens equal 4,096 after 10^6 random crossings with faults | 1,002,383 crossings, 429,652 Initiates, 12,859 stale tokens reclaimed, `FREE_COUNT` equal to the model at all 21 quiet points | `make test-long` |
| Every injected 1- to 3-bit frame error detected, none fires a class | 14,234 corrupted frames injected on each of the four builds that run `crc`, every one counted, no Initiate in a corrupted crossing | `make test` (`crc`) |
| Tests | 195 top-level tests (default, small, narrow, wide and mid builds) and 58 unit tests pass, each from a random initial state | `make test` |
| Registers and `irq_o` against the model | 353,486 of 385,020 APB reads compared with the model (198,448 of them live registers). The others are error and refused reads, checked for `pslverr_o` (a refused read also for zero data), and 38 reads that the specification lets return either of two values, which are not compared. `irq_o` compared in 20,096,372 cycles | `make test` |
| No APB access waits longer than 64 crossings | 490,448 accesses checked against the bound of their kind, the longest 226 cycles (`ROW_WRITE` during a swap), 1,516 token and luminosity accesses refused before crossing 1024. `wait_worst` drives the scrub with reads back to back and `RECLAIM` with the response FIFO nearly full | `make test` |
| CI within 30 minutes | not met with both blocks: 537 checks passed in 58 min 1 s with four jobs (commit 3cc039a), `make test` 28 min 36 s of it. Tattler-TCU alone took 24 min 6 s on the quiet machine (commit db1cac1) | `make ci` |
| Code coverage, target 90% of lines and branches | 100.0% of lines (2,222), 99.9% of branches (969 of 970) | `make coverage` |
| Test-plan cover points | 33 of 33 hit | `make coverage` |
| Formal proofs | Token conservation and ownership (8 and 16 tokens) and response ordering proved unbounded by k-induction, and every cover reached. All seven deliberate test bugs of the proofs are caught with a trace from reset (`make formal-faults`) | `make formal`, `make formal-faults` |
| Mutants | 30 in the table. 28 killed and 1 waived (M22). M19 is counted as equivalent from its resolution, proved with eqy by `scripts/mutants.py prove M19` on the RTL of db1cac1, which `make mutants` does not rerun | `make mutants` |
| Protocol model | no error in 24,328 and 58,244 states, and all three weakened copies fail | `make model`, `make model-faults` |
| Synthesis at 360 MHz, slow corner, before placement | 266,789 cells, 42 RAM macros, worst setup slack +1,024.6 ps at the default size (commit 2fa5e24); 129,979 cells, 15 macros, +1,059.5 ps at the reduced size (commit 2fa5e24) | `make synth` |
| Layout of each unit at the reduced size: every net routed, no router DRC violation, no negative setup or hold slack at WC or at BC, each unit at most 40,000 cells (the size of one layout run) | All eight units pass with the present constraints (minimum output delay -50 ps): 16,988 (`tt_class`), 15,352 (`tt_cmd`), 16,082 (`tt_history`), 33,349 (`tt_link_rx`), 21,846 (`tt_lumi`), 31,847 (`tt_prescale`), 16,126 (`tt_regs`) and 30,459 (`tt_token`) standard cells, worst setup slack +419.1 ps at WC and +808.4 ps at BC, worst hold slack +42.5 ps at WC and +14.4 ps at BC, 0 DRC violations, every net routed. The commit and the four slacks of each run are in "Synthesis and timing", section "Layout results" | `make pnr` |
| Netlist of the reduced block | `smoke`, `irq` (seed 1) and `live_reads` (seed 127) pass against the model (smoke: 2,694 slots, 323 records, 352 of 354 reads predicted), every control output is known in the 600 cycles after reset from X, and the flop models used in Verilator match the flow's in 100,000 random cycles (netlist of commit 2fa5e24) | `make gate` |

The parameter ranges (4 to 16 channels, 16 to 64 classes, 256 to 4,096 tokens, depth 4 to 32) are
tested at their ends by the small, narrow and wide builds of `make test`, which run the directed
tests, and inside them by the mid build (7 channels, 24 classes, 1,024 tokens, depth 13), which
runs `smoke` and `random`. The synthesis and layout results per unit are in
["Synthesis and timing"](doc/synthesis.rst), the verification plan in
["Verification"](doc/verification.rst), the design review in ["Design review"](doc/design_review.rst)
and the coverage in ["Code coverage"](doc/coverage.rst).

## Tattler-TCU known issues

No known fault delivers a wrong value as valid or stops an output or an access. What remains is
listed here, with the section that gives the detail.

- The block is larger than the design review expected: 129,979 cells at the reduced size against
  the estimate of 60,000 to 70,000 of fault R9 ("Design review", section "Faults and fixes"), so
  the units are laid out one by one. No layout of the whole block exists. The port budgets of the
  unit layouts compose for hold (every output holds its old value for 50 ps plus the hold
  uncertainty, as every input assumes), but the skew between the clock trees of two units is
  timed by no run ("Synthesis and timing", section "Known limits").
- The acceptance rule of the response and return streams (a response accepted in its crossing or
  the next, a return within three crossings, while the response FIFO holds at most 250 entries) is
  checked by no test ("Verification", section "Known weaknesses").
- The interface specification states the level during reset of `irq_o` only. The other outputs
  (`pready_o`, `pslverr_o`, `prdata_o`, `m_axis_tt_tvalid_o`, `cmd_valid_o` and the tready
  outputs) are driven low by the RTL while `rst_ni` is low, which we read in the RTL, and no test
  checks them during reset.
- `make ci` with both blocks takes longer than its 30-minute aim (58 min 1 s with four jobs on
  commit 3cc039a).
- M22 (reverse rotation of the return arbiter) is waived, because the specification leaves the
  rotation free within its bound. M19 is counted as equivalent from its eqy proof, which
  `make mutants` does not rerun ("Verification", section "Mutants").
- The wait bound of `RECLAIM` rests on an analysis of the RTL and on `wait_worst`, which reaches
  206 of the 576 cycles allowed in `make test`, because the response FIFO reaches 252 of its 256
  entries from the ports. The scrub bound rests on the same analysis, the assertions and a test
  with 4,095 stale bins read back to back in `make test` ("Verification", section "Known
  weaknesses").
- The 48-bit event counters pass 2^32 only where `counter_carry` moves them there from the
  testbench, their wrap at 2^48 is not simulated, and neither is the wrap of the 24-bit prescale
  counter of factor 0 ("Verification", section "Known weaknesses").
- The fakeram models and the unreset link slots start with one random value per array, so a word
  left out of an initialisation pass shows only on the seeds where its start value differs
  ("Verification", section "Known weaknesses").
- One branch arm of `tt_token`, the fall-through of the state RAM schedule, cannot be reached and
  is not excluded, because exclusions keep whole lines ("Code coverage", section "Uncovered
  code").
- The token proofs run at pools of 8 and 16 tokens, below the build range, because the ownership
  invariant grows with the square of the pool. Their SVA versions run at the build sizes
  ("Verification", section "Assertions and formal proofs").
- The Murphi model checks the crossing-level order of events, not the cycle-level schedule of the
  token state RAM ("Protocol model", section "What it leaves out").
- At gate level the hot and stuck bits of `IRQ_STATUS` are checked only while clear, because only
  `rates` and `rate_windows` raise them and `make gate` runs neither.
- Seeds are fixed. The last sweep of every top-level test over further seeds was made on an
  earlier commit, before the APB wait rules and the fixes of S6 and S7 ("Verification", section
  "Known weaknesses").
- By specification, software must not interleave the reads of two 48-bit registers of one page,
  must write an action entry's mask and command with no action-table read between them, and
  cannot tell a duplicate return that carries the token's current crossing ID from a valid one
  ("Tattler-TCU interface specification", sections "Snapshots and counters", "Page 5, command"
  and "Returns").
- The other weaknesses of the tests are listed in "Verification", section "Known weaknesses".

## Tattler-CALO

Tattler-CALO takes the tower energies of a calorimeter of 8 to 16 rows (one input link each) by 16
columns, calibrates every tower with its own look-up table, finds high towers, 2x2 clusters and
overlapping 8x8 jet patches, and sends eight 16-bit trigger words every crossing on eight output
links in Tattler-TCU's link-frame format, exactly 4+D crossings after the aligned input. It keeps
the calibrated towers and trigger words of every crossing in a storage ring that Level-1 and
Level-2 read back by event address. It follows the Data Storage and Manipulation board of "Trigger
Level 0 Architecture: TCU and DSM Boards" (section 2). Its `ID` register reads 0x54430001
(version 0.1).

```
 link_frame_i ──► tt_calo_link_rx ──► tt_calo_lut ──┬──► tt_calo_cluster ──┐
 (N_ETA x 156)    CRC, slot RAMs,     lane tables,   │    2x2 sums, local   │
                  alignment by ID,    masks, hot     │    maxima, high      ▼
                  slips, missing      monitors       │    towers        tt_calo_out ───► out_frame_o
                                                     ├──► tt_calo_jet ──► words, delay    (8 x 44)
                                                     │    blocks, patches, line, CRC
                                                     │    total Et            │
                                                     ▼                        ▼
 s_axis_req ──────────────────────────────────► tt_calo_ring ◄────────────────┘
                                                column and header RAMs,
                                                request FIFO, record buffers ──► m_axis_rec
 APB4 ◄─► tt_calo_regs (timebase, requests, shadow configuration, sticky bits) ──► irq_o
```

Features:

- CRC-16 check of every 156-bit tower frame, alignment by crossing ID into up to 32 slots per link
  in single-port RAMs shared by four links, slip, second-frame and missing-frame detection, and an
  invalid link that contributes no energy.
- A look-up table of 256 entries per tower (identity after reset), written only while the tower is
  masked once the run has started, so no crossing uses a half-written table.
- Software and automatic tower masks, hot-tower monitors over windows of 65,536 crossings.
- High-tower flags and the largest tower, 2x2 clusters with a local-maximum rule that breaks ties,
  overlapping 8x8 jet patches with masks, counts as thermometer bits, the largest patch and total
  Et, packed in eight trigger words, each a single-bit condition for a Tattler-TCU class.
- An output delay line of 0 to 31 crossings whose changes insert or drop crossings, never frames of
  the wrong crossing.
- A storage ring of 64 to 1,024 crossings read back by event address: a 16-entry request FIFO,
  one record per crossing, records of 256-bit beats in request order, NOT_HELD for a slot that no
  longer holds its crossing, and a reach given exactly in the specification.
- APB4 registers with shadowed configuration, snapshots, pointer reset and crossing-ID load at
  programmed crossings, counters, sticky fault bits and an interrupt. No access waits longer than
  14 cycles.

The ports, frames, words, registers and every rule that verification needs are in the
["Tattler-CALO interface specification"](doc/calo_interface.rst), the unit schedules in
["Tattler-CALO unit boundaries"](doc/calo_units.rst), the tests in
["Tattler-CALO verification"](doc/calo_verification.rst) and the design review rows C1 to C5 in
["Design review"](doc/design_review.rst). The software register header is
[sw/include/tt_calo_regs.h](sw/include/tt_calo_regs.h).

### Tattler-CALO measured results

Each figure names the make target that measured it, and the targets are those of the block's
plan. The test, coverage and mutant figures are from the `.ci/run` of commit 3cc039a given above,
which ran both blocks.

| Target | Result | Measured by |
| --- | --- | --- |
| Frames of aligned crossing k exactly 4+D crossings later | every frame of every test carries the aligned ID of crossing q-5-D: 32,227 sent crossings measured in the top-level tests, with D raised and lowered at swaps (`delay`) and links faulty, missing or slipping | `make test` |
| Every output frame, register read and `irq_o` against the model | 76,692 phase-0 cycles and 660,762 quiet cycles compared, 10,520 APB reads (22 with two allowed values), `irq_o` and `tready` in 692,989 cycles | `make test` |
| Every 1- to 3-bit frame error detected, no energy added | 2,413 frames with 1- to 3-bit errors injected (`link_faults` and others), the model discarding each one, and every output word, record and `CRC_ERRORS` read matching the model | `make test` |
| Every request answered in order, OK records equal to the model, no mixed crossings | 4,567 requests, 2,976 records OK and 1,259 NOT_HELD, 27,677 beats compared, slot ages from RING_DEPTH-10 to RING_DEPTH+4, one request per crossing with random and long backpressure | `make test` |
| No access waits longer than 14 cycles | 19,186 accesses checked against the bound of their kind, the longest 11 cycles | `make test` |
| Tests | 87 top-level tests (default, small, align32, hot and mid builds) and 70 unit tests of `tt_calo_cluster` against an independent implementation of the cluster rule, each from a random initial state | `make test` |
| Code coverage, target 90% of lines and branches | 100.0% of lines (1,241, 4 excluded), 99.8% of branches (536 of 537, 3 excluded) | `make coverage` |
| Test-plan cover points | 21 of 21 hit | `make coverage` |
| Mutants | 30 rows (M33 to M62): 29 killed by the test named in each row, M57 resolved as equivalent | `make mutants`, `scripts/mutants.py prove M57` |
| 360 MHz, every unit under 40,000 cells at the reduced size | synthesis: 97,266 cells and 28 macros at the reduced size, the largest unit `tt_calo_link_rx` with 30,752 cells, worst setup slack +258.5 ps; 176,610 cells and 72 macros at the default size, +139.1 ps. Hold is not repaired before layout, and no layout ran | `make synth SYNTH_TOP=tattler_calo` |

### Tattler-CALO known issues

- No layout of any Tattler-CALO unit has run, so the 40,000-cell limit and the timing at 360 MHz
  rest on synthesis before placement. There the delay-line macro input of `tt_calo_out` and one
  column-RAM enable of `tt_calo_ring` miss hold by up to 17 ps, which the layout's hold repair is
  meant to fix, and `tt_calo_link_rx` has the least setup slack (+139.1 ps at the default size),
  on the CRC of the input frame, which is checked in the cycle of arrival ("Synthesis and timing",
  section "Tattler-CALO").
- The SymbiYosys proof of the storage ring (no OK record with data of another crossing, records in
  request order and one per request) is not finished, so `make formal` has no Tattler-CALO task.
  The ring's order and content are checked in simulation by the model and the testbench's
  assertions.
- The clear of the header RAM after reset (design review C2) is exercised by no test, and
  `RING_DEPTH` 1024, the upper end of its range, runs in no test (the largest ring tested has 256
  slots) ("Tattler-CALO verification", section "Known weaknesses").
- The hot-tower window of the shipped build (2^16 crossings) ends in no test. The window logic is
  tested with windows of 2^8 crossings in the hot build ("Tattler-CALO verification", section
  "Known weaknesses", which lists the other weaknesses of the tests).
- The plan had the aligned read take an on-time frame from the link's input register. The link
  receiver instead writes every frame presented in crossing c into its slot RAM before the aligned
  reads of crossing c+1, which fixes the same fault (C1) without that path ("Design review").
- The version is 0.1, so the `ID` register reads 0x54430001.
