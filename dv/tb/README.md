# Top-level testbench

The testbench drives `tattler_tcu` through its ports only and checks it against the C reference
model, which it calls over DPI-C. Every event of a port crossing is reported to the model in cycle
order, `tt_model_end_crossing` runs once per crossing, and the model's results are compared with
what the block presents.

## Structure

| File | Content |
| --- | --- |
| `tt_tb_pkg.sv` | DPI-C imports, register addresses, frame CRC, random number generator |
| `tt_tb.sv` | clock, reset, DUT, timebase and crossing IDs, verdict and figures |
| `tt_tb_drivers.svh` | strobe, links, busy, luminosity, streams and APB, driven at the falling edge |
| `tt_tb_monitor.svh` | sampling at the rising edge, model calls, scoreboards |
| `tt_tb_config.svh` | APB tasks, table and request helpers, traffic generator, drain |
| `tt_tb_tests.svh` | test sequences, one process per test |
| `tt_tb_errors.cpp` | simulator error count, so an assertion failure ends with a verdict line |
| `tt_tb.vlt` | width waivers for testbench arithmetic |

All inputs change at the falling edge and all outputs are sampled at the rising edge, so the
testbench sees each cycle exactly as the block does. The testbench numbers crossings itself from
the strobe it drives, and it keeps the local ID, event address and alignment latency of every
crossing from the requests it writes. It does not read any value from inside the block.

## Checks

Against the model:

* the command word at phase 0 of every crossing from crossing 4, with `cmd_valid_o` low in every
  other cycle;
* every record transfer, in stream order;
* every APB read the model predicts, and `pslverr_o` of every access;
* `FREE_COUNT` at quiet points, where all partitions are held busy and the streams have drained.

From the specification alone:

* the crossing-ID field of slot `n` equals the aligned ID of crossing `n-4`;
* Ignore carries no fields, start-up slots carry Ignore, no fourth Initiate in a row, and the
  minimum gap where a test enables it;
* every record matches the token, crossing ID, DAQ command, mask, crossing number and event
  address of its Initiate, and every Initiate yields one record;
* every response issued was accepted, and a valid response accepted with `k` entries ahead is
  issued within `4(k+1)` crossings;
* stream tready is low before crossing 1024, at most one return per cycle and two per crossing,
  one response per crossing, records hold until taken and carry `tlast`;
* `FREE_COUNT + ALLOCATED_COUNT = N_TOKENS`, `ID`, `PARAMS`, `XNUM`, `XID`, and the snapshot
  copies of `INITIATES`, `ABORTS`, `ACCEPTS` and `RECORDS_SENT` counted from the ports;
* a closed record is presented in the next crossing whose tready is high throughout.

A cycle watchdog, an APB wait limit and any RTL assertion end the run with `FAIL`.

## Running

`make test` builds every variant and runs the list in `dv/run_tests.py`, and `make test-long`
runs the 10^6-crossing token test. A single test runs as

```
build/tb/default/Vtt_tb +TEST=random +SEED=3
```

with `+MAX_ERRORS=n` to continue past the first mismatch, `+VERBOSE` to print request writes and
`+TRACE_FROM=a +TRACE_TO=b` to print every port of crossings `a` to `b` cycle by cycle.
Tests that fail for a listed reason go into `dv/tests/known_issues.txt`, one pattern such as
`small/lumi/*` and its reason per line.

| Test | Stimulus |
| --- | --- |
| `smoke` | a few classes, actions, factors and two swaps, clean traffic, error accesses |
| `random` | random classes, deadtime, busy hold and masks, traffic with responses, returns and record backpressure |
| `crc` | every 1-, 2- and 3-bit error of the 44-bit frame, no class may fire |
| `links` | missing, extra and out-of-window frames, slips either way, strobe faults, latency changes |
| `reset` | resets at random phases, accesses in the first cycle after, ID loads |
| `tokens` | duplicate, unknown and stale returns, races, Abort behind 40 entries |
| `token_random` | random returns with faults and conservation checks |
| `long` | the same for 10^6 crossings (not in `make test`) |
| `resp_bound` | saturating triggers and a full-rate response burst up to a full FIFO |
| `deadtime` | each deadtime rule alone, then together, with the veto counters |
| `history` | past and future windows 0 to 3 and 2,047, a stalled record stream |
| `lumi` | bin sequences, swaps on a bin, idle bins, swaps on a trigger crossing |
| `corner` | old frames after an ID load, lowered factors, responses into an empty FIFO |
| `rates` | stuck and hot bits over two rate windows with automatic masks |
