# Eburonia-BC

Eburonia-BC is a per-antenna beamformer-channelizer node for a large
centimetre-wave interferometer, written in SystemVerilog. It takes one
antenna's two sub-bands in both polarizations as four complex 8+8-bit streams
at 250 MS/s, tracks delay and fringe phase, channelizes every stream, and sends
the kept channels out on a 512-bit AXI4-Stream. Every sample carries its 64-bit
sample count, and every latency in the node is a fixed number of samples.

```
 ingest clock     |  core clock (437.5 MHz, 7/4 of the sample rate)
                  |
 AXIS in 64b ---> [ingest + time base] --slot, count, 4 samples-->
                  |       [model evaluator] --delay, phase per stream--+
                  |                                                    v
                  |  per stream x4: [resampler] -> [rotator] -> [polyphase front end] -> [FFT + reorder] -> [channel stage]
                  |                                                                                          |
 AXIS out 512b <--+                    [output packetizer] <------------ antenna channels -------------------+
                  |
 APB4, irq <------+--> [control: banked settings, tables, counters, status] --> every unit
 ring E/W  <------+--> (held idle: ring transport not built yet)
```

## Features

- Ingest over a 64-bit AXI4-Stream with the sample count in TUSER, a 64-entry
  clock-crossing FIFO, a time base that locks to the gateway's counts and fills
  gaps with flagged zeros so frames never slip, and loss-of-lock detection.
- Cubic delay and phase models per stream, evaluated by forward differencing in
  exact wide integers.
- Resampler window of 512 samples per stream with a 24-sample tap line that
  slips by 0, 1 or 2 samples per output, clamping and jump flagging. The output
  is the tap at the integer delay (the fractional interpolator is not built).
- Phase rotator with a dithered 32-bit phase, an 18-bit quarter-wave table and a
  rounding complex multiply.
- Polyphase front end with 8 taps per branch and a loadable prototype, and a
  radix-2^2 single-path delay-feedback FFT built for run-time lengths (leading
  stages bypass, odd and even log2 N), 18+18 internal with a per-stage scaling
  schedule, saturation flags and a fixed-latency reorder buffer.
- Channel stage that keeps the 7N/8 useful channels, applies a complex bandpass
  gain and requantizes to 8+8 and 4+4 with rounding and symmetric saturation.
- Output packetizer with headers carrying stream, timestamp, FFT length,
  chunk, epoch and flags, and an SRAM output FIFO that drops whole packets
  under backpressure and counts them.
- APB4 control with two settings banks per stream and beam, indirect table
  windows with broadcast writes, counters, sticky status and an interrupt.
- SECDED on every RAM, with error counters, capture and injection.

The specification is in `doc/` (reStructuredText): `doc/architecture.rst`
gives every equation the RTL matches bit for bit, and `doc/interface.rst` gives
the ports, packet formats, resets and registers. Software uses `sw/ebc_regs.h`,
which `scripts/gen_regs.py` generates.

Until the commit engine exists, software writes the active bank of a stopped
stream and then sets its enable bit. The stream starts at the first multiple of
8,192 that is at least 1,024 samples after the time base at the write, so frames
stay aligned. A stop works the same way.

## Builds

| Build | File list | Streams | Max N | Beams and ring | Spectrometer |
|---|---|---|---|---|---|
| Default | `rtl/ebc_default.f` | 4 | 8,192 | parameter set, not built yet | parameter set, not built yet |
| Correlator | `rtl/ebc_correlator.f` | 4 | 8,192 | no | no |
| Reduced | `rtl/ebc_reduced.f` | 2 | 1,024 | parameter set, not built yet | parameter set, not built yet |

The reduced build is the one `make pnr` is meant to use (at most 1,024 points,
two streams and a short skew buffer). `make pnr` does not exist yet.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3 and
NumPy. The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang (warnings as errors) on every build
and checks Verible formatting. `make test` runs the unit tests and the
top-level tests. `make elab` reads each build into Yosys and fails on a latch,
a combinational loop, or an undriven or multiply driven net. `make mutants`
runs the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy of the
tree. `.ci/run` installs what is missing, runs the test command and
`make mutants`, and ends with a line `N passed, N failed`. Known failures
(`dv/known_failures.txt`) are reported on their own line and are not counted
as failed. Two runs on an 8-core machine took 21 and 27 minutes, of which the
mutants took 8 and 12.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Channelizer arithmetic noise below the 8-bit input quantization noise, N = 8,192, Gaussian input | at least 20 dB | 36.85 dB | `make test-channelizer` |
| Model evaluator error over a 10 s segment | spec bound 7e-10 samples, 1.3e-8 turn | 4.9e-10 samples, 6.4e-9 turn | `make test-model-eval-long` (outside CI) |
| Rotator worst spur, constant tone | lower with dither | -72.2 dBc without, -100.7 dBc with | `make test-rotator` |
| Output FIFO, four streams at 8+8, TREADY low without loss | (none stated) | 2,560 cycles (5.85 us) | `make test-packetizer` |
| Ingest at the largest playout delay (48) | no TREADY drop | 20,224 samples, none, FIFO peak 44 of 64 | `make test-ingest` |
| Ingest beat to output header, constant per stream | fixed | 2,799 samples (4,899 core cycles) at 1,024 points, 17,149 samples (30,012 cycles) at 8,192 points | `make test-top` |
| Output against the reference model | bit-exact | every compared packet equal, four streams on one node and on each node of the four-node harness | `make test-top`, `make test-ring` |

The throughput, resampler accuracy and reconfiguration targets are not measured
yet, because the units they need are not built.

## Known issues

Features not built yet:

- Fractional interpolator of the resampler (24 taps, 1,024 phases, loadable
  coefficients), so the resampler accuracy target is not measured.
- Run-time FFT length switch: the control block accepts only the build's
  largest length. The FFT and polyphase front end are built for every length.
- Commit engine (armed changes, arm checks, bank copy and shadow-bank lock).
- Beam weighting, ring transport and skew buffer: the ring outputs are held at
  zero and the ring inputs are ignored.
- Spectrometer, background scrubber.
- `make pnr`, `make synth`, coverage, formal.

Deliberate test bugs that survive (listed in `dv/known_failures.txt`, so that
CI reports them as known failures):

- M05 and M08 are waived. Each reads one element past a packed port, which
  gives X in four-state simulation and 0 in the two-state testbench.
- M26 is open. It changes an elaboration check on constants and looks
  equivalent, but its eqy proof has not been run to completion.
- M21 and M27 are proved equivalent by eqy, and M16 only on the cycles where
  the reorder output is valid. The proofs run in `make mutants-eqy`, outside
  CI (see `dv/mutants/survivors.rst`).

Weaknesses found and not fixed:

- Ingest: draining stale beats at one per slot instead of one per core cycle is
  not caught by any test, and the drop of a discontinuous beat when the count
  FIFO is full is not tested.
- Resampler: after a jump, a delay that moves faster than about 0.4 samples per
  sample keeps outputs zeroed until the tap line is full (the specification
  states this).
- Control: a table request that no unit answers holds PREADY low with no
  timeout.
- FFT: the delay lines of spans 128 and above use one-read one-write RAMs, for
  which ASAP7 has no macro of that size.
- Packetizer: the unit test does not predict which packet a full FIFO drops,
  only that drops are whole and counted exactly.
- Model evaluator: no test drives a time-base jump, and the 10 s segment runs
  only in `make test-model-eval-long`.
- Control: the playout register accepts values below 2, which the ingest needs
  at least.
- Top level: the testbench loads only part of the prototype and gain tables,
  because the table window takes about 26 cycles per word. Ring links are
  checked only for staying idle.
- `make mutants-eqy` (the equivalence proofs of the survivors) takes over an
  hour and is not part of CI.
