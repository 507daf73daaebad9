# Eburonia-BC

Eburonia-BC is a per-antenna beamformer-channelizer node for a large
centimetre-wave interferometer, written in SystemVerilog. It takes one
antenna's two sub-bands in both polarizations as four complex 8+8-bit streams
at 250 MS/s, tracks delay and fringe phase, channelizes every stream at a
length chosen per stream at run time, sends the kept channels out on a 512-bit
AXI4-Stream, and sums ten true-time-delay beams with its neighbours around a
ring. Every sample carries its 64-bit sample count, every change lands at an
armed count, and every ring partial sum carries its timestamp and epochs.

```
 ingest clock     |  core clock (437.5 MHz, 7/4 of the sample rate)
                  |
 AXIS in 64b ---> [ingest + time base] --slot, count, 4 samples-->
                  |       [model evaluator] --delay, phase per stream--+
                  |                                                    v
                  |  per stream x4: [resampler + interpolator] -> [rotator] -> [polyphase front end] -> [FFT + reorder] -> [channel stage]
                  |                                                                                                           |   |   |
                  |                       +------------------------------- 8+8 channels -------------------------------------+   |   |
                  |                       v                                                                                       |   |
 ring E/W in  ----+--> [receive queues] -> [skew buffer] -> [2 direction engines + beam lanes] -> [transmit queues] --> ring E/W out
                  |                                               | tail beams                                                    |   |
 AXIS out 512b <--+                      [output packetizer] <----+------------------------- antenna channels -------------------+   |
                  |                              ^                                                                                    |
                  |                       [spectrometer] <-------------------------------------------------------------------------+
 APB4, irq <------+--> [control + commit engine: banked settings, arms, tables, counters, status] --> every unit
```

## Features

- Ingest over a 64-bit AXI4-Stream with the sample count in TUSER, a 64-entry
  clock-crossing FIFO, a time base that locks to the gateway's counts and fills
  gaps with flagged zeros so frames never slip, and loss-of-lock detection.
- Cubic delay and phase models per stream, evaluated by forward differencing in
  exact wide integers. A segment restarts only from a bank whose load bit is
  set.
- Resampler with a 512-sample window, a 24-sample tap line that slips by 0, 1
  or 2 samples per output, and a 24-tap, 1,024-phase interpolator with a
  loadable SECDED coefficient table. The default table comes from
  `scripts/gen_resampler_coef.py` (NumPy and SciPy), which writes
  `dv/tests/cases/resampler_coef.memh`. You regenerate it with
  `python3 scripts/gen_resampler_coef.py`.
- Phase rotator with a dithered 32-bit phase, an 18-bit quarter-wave table and a
  rounding complex multiply.
- Polyphase front end with 8 taps per branch and a loadable prototype, and a
  radix-2^2 single-path delay-feedback FFT whose length N is switched per
  stream at its armed count, for every N from 256 to 8,192, with seven refill
  frames flagged and the same latency at every N.
- Channel stage that keeps the 7N/8 useful channels, applies a complex bandpass
  gain and requantizes to 8+8 and 4+4 with rounding and symmetric saturation.
- Commit engine: arms over any set of the four streams and ten beams, checked
  in a fixed number of cycles against every reject rule, landed by every unit
  at exactly the armed count, released with a copy that clears the model's load
  bit, and shadow banks locked from the check to the copy. Streams start and
  stop by arms.
- Beams and ring: a skew buffer per stream with count tags, two direction
  engines that combine, forward or generate every unit of every flow, weights
  stepped across the channels per beam and stream, store-and-forward receive
  with CRC-32, header-only skip packets after a loss, per-link transmit queues,
  and beam packets from the tail node.
- Spectrometer: per-channel power and saturation counts over a banked number of
  frames, dumped and cleared in one pass, with integrations cut short by a
  landing that changes the length or the spectrometer settings.
- Output packetizer with antenna, beam and spectrometer packets, and SRAM
  output FIFOs that drop whole packets under backpressure and count them.
- APB4 control with posted table writes, a table time-out, indirect table
  windows with broadcast writes, counters, sticky status and an interrupt.
- SECDED on every RAM, with error counters, capture and injection, and a
  background scrubber that walks the prototype, coefficient and gain tables in
  free RAM cycles, writes back corrected words and reports double-bit errors.
- Counters for every event the specification names, per stream, per link and
  cause and per RAM group, under one rule for saturation and clearing
  (`doc/interface.rst`).

The specification is in `doc/` (reStructuredText): `doc/architecture.rst`
gives every equation of the stream datapath, `doc/ring.rst` those of the beams
and the ring, `doc/commit.rst` the arms, and `doc/interface.rst` the ports,
packet formats, resets and registers. Software uses `sw/ebc_regs.h`, which
`scripts/gen_regs.py` generates.

## Builds

| Build | File list | Streams | Max N | Beams and ring | Spectrometer | Skew rows |
|---|---|---|---|---|---|---|
| Default | `rtl/ebc_default.f` | 4 | 8,192 | yes | yes | 1,024 |
| Correlator | `rtl/ebc_correlator.f` | 4 | 8,192 | no | no | none |
| Reduced | `rtl/ebc_reduced.f` | 2 | 1,024 | yes | yes | 256 |

`make synth` synthesizes and times a build one unit at a time, and `make pnr`
lays out the reduced build's units one at a time (`syn/README.rst`).

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Verible,
Python 3, NumPy and SciPy, and ccache if you want repeated builds to be fast.
CI runs six make targets in five commands:

```
make lint elab
make test
make coverage
make formal
make mutants
```

`make lint` runs Verilator `-Wall` and slang (warnings as errors) on every build
and checks Verible formatting. `make elab` reads each build into Yosys and fails
on a latch, a combinational loop, or an undriven or multiply driven net.
`make test` runs the unit tests, the single-node top-level tests and the
four-node ring tests. `make coverage` merges the coverage data that the tests
of `make test` left in `build/cov` and reports it, so you run it after
`make test`. `make formal` runs the SymbiYosys proofs of `dv/formal/`, one target each
(`make formal-<name>`), and fails on a counterexample, an undecided proof or a
time-out. `make mutants` runs the
deliberate test bugs of `dv/mutants/table.tsv` and `dv/mutants/hand.tsv`, each
on a copy of the tree against its named case (`dv/mutants/cases.tsv`), and the
short equivalence proofs of the survivors beside them.

Each simulator is built once, with the coverage flags, and serves both
`make test` and `make coverage`. Every build and every test case is its own
make target, so `make -j` runs them side by side. The C++ of every simulator is
compiled through the calling make, so that `make -j N` keeps to N jobs in all.
The four-node harness is built once for each parameter set and the ring tests
are listed first, because the four-node build and the longest ring test make
the longest chain of `make test`. CI also makes the single-node harnesses'
C++ compile and the single-node tests wait for the four-node harness
(`TB_FIRST=build/tb/ring/sim`), because a running compile or test holds one
of make's job slots and would keep the four-node compile from the cores. The
single-node harnesses are still verilated beside it, which takes one core
each. The log of every simulator build (`<simulator>.log`) ends with the
processor time that Verilator and the C++ compile took.

Verilator writes a C++ file for every testbench class, and each compile loads
the precompiled header of the model, which costs about 1.7 s of processor
time in a top-level harness however small the file. The build therefore
groups the files under 2,000 lines into units of up to 20,000 lines
(`scripts/group_cpp.py`), which takes the tb10 harness from 293 compiles to
61.

The top-level tests are listed in `dv/tests/cases/top_tests.txt`, one a line
as name, build, seed and plusargs of the simulation (for example `+ROUNDS=4`).
You run one with `make tb-run-<name>`. Each simulation run, unit or top-level,
has a wall-clock limit of 1,800 s. A random test runs in CI with plusargs that
keep it to a few minutes, and its long form is listed in
`dv/tests/cases/long_tests.txt` in the same format. `make test-long` runs every
long form with a wall-clock limit of four hours, and `make tb-long-<name>` runs
one. A test's long form adds `+LONG=1`, which restores the waits and table
loads that its CI form shortens. `ring_random_a` to `_c` have no shorter form,
because their three beam arms already sit at the least spacing that the beam
arm rules allow (32,768 counts from beams on to beams off).

A unit test runs one of its cases alone when you name it, for example
`make test-ingest CASE=gap` or `make test-control CASE=table
CONTROL_CONFIGS=default`. `make mutants` uses this to run each deliberate test
bug against the case that kills it.

`.ci/run` installs what is missing, runs the five make commands above on every
core (`nproc`), prints the time of each, and ends with a line
`N passed, N failed`. It runs four parts side by side: `make lint elab`,
`make test` and then `make coverage`, `make formal`, and `make mutants` (two
rows at a time on eight cores). Every part stops at a budget of 6,300 s
(`CI_BUDGET`), and a part that is stopped fails. It keeps one ccache folder
(`build/ccache`) for the builds of `make test` and the copies of
`make mutants`. A unit copy is built without coverage. A top-level copy keeps
the coverage flags, so that it compiles the same C++ as `make test` and takes
all but the changed files from the cache. It runs after the unit copies, and
it waits for `make test` to finish the same harness when that build has
started in the tree.

Line coverage is counted in the RTL only (`dv/coverage/testbench.vlt`), the
four-node harnesses count only the cover points (their RTL lines are the
single-node harness's four times over), and the sine and twiddle ROMs are
constant tables rather than case statements.
This keeps the instrumented simulators smaller: the testbench exclusion and the
sine table alone took the tb10 harness from 1.28 to 0.88 million lines of C++.

### Known failures

A test that fails and stays in is listed in `dv/known_failures.txt` by the name
of its `TEST` line, with its reason. CI reports it on its own line and does not
count it as failed. The control unit testbench reads the list as well
(`+known=`), so that a listed case prints its `TEST ... FAIL` line without
ending the simulation with an error. A listed test that passes is counted as passed and
reported as `ci: known failure <name> now passes, remove its line`, so that
its line is removed. CI counts as failed:

- every `TEST <name> FAIL` line of a test that is not listed,
- a make target that fails without a `TEST ... FAIL` line of its own, for
  example a build error,
- a listed test that does not run,
- a make command that prints no `TEST` line, or a target that does not exist.

### Targets outside CI

These targets run outside CI because they are long by nature or need tools CI
does not install:

| Target | What it runs | Last passed |
|---|---|---|
| `make test-throughput` (`tb-long-throughput`) | four nodes at 8,192 points with ten beams, 200,000 samples per stream | passed on the final RTL, see Measured results |
| `make test-long`, `make tb-long-<name>` | every long form of `dv/tests/cases/long_tests.txt`, among them the tb13 random tests with the whole resampler table (`+WIDE=1 +STEPS=60`) and the four-node fault tests with `+ROUNDS=4` | all 52 passed on the final RTL (`make -j3 test-long`, 63 minutes beside the CI run and layouts) |
| `make test-model-eval-long` | model evaluator over 10 s segments of two geometries and both delay limits | on the RTL of the figure under Measured results |
| `make model` | the two Murphi models of the ring (Debian package rumur), the pipeline model also from a reset (`ring_lock`) | on this release's ring rules: `ring_msg` 1,443,941 states in 59 s, `ring_pipe` 3,212,088 states in 33 s; `ring_lock` fails (see Known issues) |
| `make synth`, `make synth-<unit>` | the OpenROAD flow's synthesis of every unit of a build (`SYNTH_BUILD`, default `default`) on ASAP7 from one config and SDC, static timing at the slow corner, and one table of the units | every unit of both builds passes, see Measured results |
| `make pnr`, `make pnr-<unit>` | place and route of the reduced build's partitions, one flow run each, with setup and hold at the slow and fast corners | 39 partitions pass on the final RTL, the others not run to the end, see Known issues |
| `make mutants-eqy` | every equivalence proof of surviving deliberate test bugs with all of its controls (`make mutants` runs the proofs with two controls) | see `dv/mutants/survivors.rst` |
| `make formal-faults` | each proof's harness on a copy with its deliberate test bug (`dv/formal/faults.tsv`), which must fail; `FAULTS=<proof>:<label>` picks rows | 19 rows; the six rows of `packetizer_reader` and the rows of `commit`, the three packetizer region proofs and `mac_sum` were run on this release's harnesses and caught, the other eight were caught on the previous release's |
| `make test-reduced`, `make tb-reduced-<name>` | the single-node tests of `dv/tests/cases/reduced_tests.txt` (`top_basic` and `top_beam_skip_rate`) on a harness with the reduced build's top parameters, which `make netlist-top-test` uses | `top_basic` passed on the RTL and with the netlist of each of the 12 reduced units in place, a few at a time (`syn/README.rst`, Netlist checks). Both passed on the RTL of this release, `top_beam_skip_rate` with no netlist |
| `make mutants-cases` | every named case of the deliberate test bugs on the unchanged tree, where each must pass | every case of the drawn rows, the top-level tests of the hand-placed rows not run (`dv/mutants/survivors.rst`) |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Channelizer arithmetic noise below the 8-bit input quantization noise, N = 8,192, Gaussian input | at least 20 dB | 36.85 dB | `make test-channelizer` |
| Resampler interpolation error across the useful band, worst frequency bin over 64 delays spread over the phase range | at most -40 dB | -46.40 dB (worst band average -50.44 dB, a delay moving across an integer -50.47 dB) | `make test-resampler-accuracy` |
| Model evaluator error over a 10 s segment | spec bound 7e-10 samples, 1.3e-8 turn | 4.9e-10 samples, 6.4e-9 turn | `make test-model-eval-long` (outside CI) |
| Rotator worst spur, constant tone | lower with dither | -72.2 dBc without, -100.7 dBc with | `make test-rotator` |
| Length change, first valid frame after the armed count, every change of the test | within nine frames | the eighth frame | `make test-channelizer` |
| Output FIFO, four streams at 8+8, TREADY low without loss | (none stated) | 2,560 cycles (5.85 us) | `make test-packetizer` |
| Ingest at the largest playout delay (48) | no TREADY drop | 20,224 samples, none, FIFO peak 44 of 64 | `make test-ingest` |
| Reconfiguration: a change of stream 1 from 1,024 to 256 points and from 8+8 to 4+4 lands at its armed count, the other streams stay identical to a run without the change (every chunk compared, 40 per stream), first valid new-mode frame | within nine frames | lands at the armed count, other streams identical, the eighth frame | `make test-top` (`top_reconfig`) |
| Ingest beat to output header, constant per stream | fixed | 2,805 to 2,830 samples by stream at 1,024 points, 17,155 to 17,181 samples by stream at 8,192 points, each constant over the run | `make test-top` (`top_basic`, `top_full13`) |
| Output against the reference model, single node | bit-exact | every packet equal in every passing single-node test, including arms, the interpolator crossing an integer inside a frame, random settings and spectrometer dumps | `make test-top` |
| Throughput: four streams at 8,192 points, ten beams, four nodes, 204,800 samples per stream counted from the first valid frame | no blanked or flagged sample, every link under 75 % | no flagged antenna or beam packet, no fault counted, 2,560 packets per node equal to the model; link load 73.68 % and 73.64 % on the two most loaded links, 44.18 % to 58.93 % on the others (link counters), on the final RTL | `make test-throughput` (outside CI, run as `tb-long-throughput` of `make test-long`, 388 s beside the CI run and layouts) |
| Ring link load from the link counters, five beams in one direction at 256 points on the four-node harness | under 75 % (the throughput target's figure) | 73.61 % to 73.72 % on the three loaded links | `make test-ring` (`ring_five_beams_256`) |
| Ring link load, six beams in one direction at 256 points | 88 % in the ring specification (Ring load), no drop | 88.32 % to 88.36 % on the three loaded links, no drop, every packet equal to the model | `make test-ring` (`ring_six_beams_256`) |
| Slow-corner setup slack by unit after synthesis, default build, cell delays only, each unit port budgeted at 55 % of the period (`syn/README.rst`) | no negative slack at 437.5 MHz (core) and 250 MHz (ingest) | ring +30.7 ps (1,064,421 cells, 932 macros, on the RTL before its split into partitions), packetizer +198.7 ps (184,800, 90), fft +124.3 ps (143,288, 127), control +434.8 ps (98,387), resampler +252.8 ps (74,207, 9), pfb +458.6 ps (61,809, 60), spectrometer +19.7 ps (60,847, 224), model_eval +138.4 ps (28,523), rotator +360.3 ps (16,139), channel +314.0 ps (14,031, 7), ingest +443.0 ps core and +1,075.3 ps ingest (10,145, 3), ecc_merge +695.8 ps (448), scrub +817.3 ps (140); no failing endpoint in any unit; the whole build at least 2,688,295 cells and 2,061 macros without the top's own logic, summed from these reports | `make synth-<unit>` (outside CI) |
| The same for the reduced build | as above | ring +102.6 ps (750,924 cells, 364 macros, on the RTL before its split into partitions), packetizer +405.4 ps (153,966, 54), fft +496.5 ps (93,917, 15), control +394.5 ps (77,299), resampler +252.8 ps (74,207, 9), pfb +458.6 ps (59,420, 111), spectrometer +433.8 ps (18,938, 14), model_eval +167.5 ps (16,157), rotator +360.3 ps (16,139), channel +313.5 ps (13,849, 1), ingest +333.2 ps core (8,184, 3), ecc_merge +763.0 ps (364), scrub +817.3 ps (132); the whole build at least 1,543,212 cells and 707 macros without the top's own logic, summed from these reports | `make synth-<unit> SYNTH_BUILD=reduced` (outside CI) |
| Layout of the reduced build's partitions, every net routed, no router DRC, setup and hold at the slow (WC) and fast (BC) corners | no violation, no negative slack | on the final RTL or on RTL with the same logic, 39 of the 54 partitions and units pass (every row of `syn/README.rst`, Layout, without a mark), among them the four packetizer partitions of this release's reader: `packetizer_own` (16,569 cells) WC +256.6 / +24.2 ps and BC +633.5 / +21.1 ps, `packetizer_region` (26,492, 18 macros) +145.1 / +35.8, +568.5 / +29.3, `packetizer_beams` (25,101, 18 macros) +149.4 / +10.8, +545.9 / +16.9 and `packetizer_spectrum` (27,704, 18 macros) +5.5 / +26.2, +550.7 / +21.7, and `ring_rx_arrival` (8,870) +36.1 / +20.1, +553.0 / +13.5; three control partitions pass on earlier RTL; the others have no passing layout (Known issues) | `make pnr-<partition>` (outside CI) |
| Gray pointer crossings of both ingest FIFOs, both directions (`syn/README.rst`, Constraints) | entry pointer path at most 1,714 ps slower than the data pointer path, and each pointer's bits within one write interval (4,000 ps into core, 2,285.7 ps into ingest), met by a 1,500 ps max delay on every pointer path and no unlisted crossing | 26 bounded paths, none unlisted, worst slack +1,298.5 ps after synthesis of both builds, +1,268.7 ps (WC) and +1,400.0 ps (BC) after layout | `make synth-ingest`, `make synth-ingest SYNTH_BUILD=reduced`, `make pnr-ingest` (outside CI) |
| Line and branch coverage of the default build's RTL (Verilator's line and branch points), per RTL folder and in total, and the test plan's cover points | at least 90 % of lines and 90 % of branches per unit and in total, every cover point hit | over the CI tests of one `.ci/run` of this release: 99.1 % of lines (962 of 971) and 98.3 % of branches (1,432 of 1,457), every folder at or above 96.8 % of lines and 90.9 % of branches (the rotator's 20 of 22); every cover bin of the single-node and four-node covergroups hit (`change_cg` 35 of 35) | `make coverage` |
| Four-node ring against the reference model | bit-exact | every ring, beam and antenna packet equal in every passing four-node test | `make test-ring` |

The throughput figures were measured on the final RTL. The link loads of `ring_five_beams_256` and `ring_six_beams_256` were
measured on an earlier release, before the ring's pick order and delay limit
changed, and were not taken again. The four-node bit-exact row and the
coverage come from the CI run of this release, and the synthesis figures from
the runs described in `syn/README.rst` (Results). The other figures were
measured on the RTL that CI runs.

## Known issues

Features not built yet:

- The packetizer region's data proof is bounded (19 cycles), because its
  induction step kept finding unreachable states and the solver ran past 7
  minutes with the assertions that excluded them. The commit engine and the
  region's descriptor proof now close by induction (`doc/verification.rst`,
  Formal proofs). The two sides of the ingest are proved apart, each against
  its own model of the crossing FIFOs.
- A receive header is kept in flops, not in a SECDED RAM, because the engine
  reads the head entry in the cycle after it moves the pick pointer and a
  rewind moves it back to the oldest entry. The flow's memory limit is raised
  for the ring, the top and the receive queue's entry stores in
  `syn/config.mk` for that reason. A double-bit error in a receive header
  therefore has no rule and no test.

Targets not met or not measured:

- Synthesis: every unit of both builds meets timing (see Measured results),
  and every partition of the reduced build meets its port budget with no
  output reached from an input (`make synth-<partition>
  SYNTH_BUILD=reduced`, `syn/README.rst`, Partitions). The default build's
  partitions were synthesized only for the own logic of the control block,
  the packetizer, the pfb and the fft, which also pass. Timing is before
  placement, with cell delays only, and the glue of the top level between
  units is budgeted but not timed. The whole `ring` of both builds was not
  synthesized again after its split into partitions, so its rows under
  Measured results are from the RTL before it, and the path through the
  shared pick decision is timed only in the partitions.
- The error injection input `inject_i` reaches the write data of every RAM
  macro in the same cycle, through the injection XOR of the RAM wrapper. In
  `pfb_own` it has +418.0 ps (reduced) and +431.7 ps (default) after
  synthesis, and it is the only input of that partition that reaches a
  macro pin. It was not checked in the other units, and no layout has shown
  whether the macros' late clock needs hold buffers on it.
- Layout (`make pnr`): the target covers every unit of the reduced build,
  54 partitions and units, and fails, because 12 of them have no passing
  layout on the final RTL. `make pnr` itself was not run as one command.
  Each partition was run alone with `make pnr-<partition>`, several side by
  side, with only one detailed routing at a time, because each takes 12 to
  17 GB. `syn/README.rst` (Layout) lists every partition without a layout
  on the final RTL and why. In short: `pfb_own` (its -56.4 ps path is
  removed in the RTL, and its new layout was still routing at the end of
  the session), both ring engines, `ring_rx`, `ring_tx`, `ring_rows` and the
  skew buffer (floorplans mended or runs held, none finished), `ring_own`
  (46,470 pins ask for a die of about 1.1 mm square, no floorplan made),
  `control_own` (stopped before routing its 500 um die), `ring_lanes`,
  `ring_rx_entries` and `ring_rx_front` (not started); and three control
  partitions have layouts only from the RTL before the change of their read
  path.
- The whole default build is at least 2,688,295 cells and 2,061 macros and
  the reduced build at least 1,543,212 cells and 707 macros, summed from the
  unit reports, without the top's own logic outside its units. `make
  synth-table` was not run on the final RTL, because those reports come
  from several build folders (`syn/README.rst`, Results).
- The whole reduced netlist (`make synth-top SYNTH_BUILD=reduced`) has not
  been synthesized from this RTL. `make netlist-top-test NETLIST_BUILD=reduced`
  ran `top_basic` on the reduced harness with the netlist of each of the 12
  reduced units in place, a few units at a time, and every run passed (48
  packets of both streams equal to the model). The netlists of the control
  block and the packetizer were checked together in one run on the RTL before
  the change of the control read path, and the control netlist again alone
  after it (`make netlist-top-test NETLIST_UNIT=control`), and both also pass
  `make netlist-xcheck`. `top_basic` forms no beam and leaves the spectrometer off, so its beam and
  dump paths saw only reset. All twelve in one build reached 5.1 GB and did
  not finish the Verilator step in 25 minutes, and none of the Verilator
  options tried lowered the peak (`syn/README.rst`, Netlist checks). The
  ring's netlist was not checked from X, because Icarus passed 6 GB while
  elaborating it. The test uses the project's own models of the two ASAP7
  flops (`syn/ebc_asap7_flops.sv`), because Verilator 5.052 gave a flop fed
  straight from another flop the new value with the flow's models, which
  Icarus did not. `make netlist-xcheck` passed on every reduced unit but the
  ring and the packetizer, whose netlist left `m_axis_tlast_o` unknown
  after reset while TVALID was low. TLAST is now held low without a beat,
  and the check passes on the packetizer's netlist of this release with
  TLAST among the known outputs (`make netlist-xcheck NETLIST_UNIT=packetizer
  NETLIST_KNOWN='valid|last|init_done|drop|ecc_o'`).
- CI aims at half an hour for `.ci/run` on the 8-core machine and at under
  100 minutes on two cores (`taskset -c 0,1 .ci/run`). The run of this
  release on a clean clone of the tree, with an empty HOME and the system's
  own PATH, on the 8-core machine with up to six layouts and the long forms
  beside it (load average about 17 to 26), took 3,790 s (63 minutes): `make
  lint elab` 275 s, `make formal` 694 s, `make test` 2,079 s, `make
  coverage` 6 s and `make mutants` 3,790 s, side by side. It ended with
  `629 passed, 2 failed`, with 54 known failures, every one a deliberate
  test bug listed in `dv/known_failures.txt`. Both failures were
  `test-resampler-accuracy`, which found no scipy, because that Python
  refuses pip outside a virtual environment. `.ci/run` now installs
  Debian's `python3-scipy` in that case, and the test then passed alone
  (-46.40 dB). The whole run was not repeated after that change. The
  half-hour aim was therefore missed in this run and not shown on a quiet
  machine, and the two-core aim is unmeasured.
- The changes behind that were measured one by one, in processor time,
  because the machine was shared (load average about 19):

  | Step | Processor time | Make target |
  |---|---|---|
  | tb10 harness, uncached, one file a compile | 58 s Verilator, 1,052 s C++ (489 s of it in the 235 files under 2,000 lines) | the two steps of `make build/tb/tb10/sim` run by hand with `CCACHE_RECACHE=1`, each compile timed |
  | tb10 harness, small files grouped, every other file from the cache | 54 s C++ | `make build/tb/tb10/sim` |
  | Four-node harness in the CI run, small files grouped, uncached | 109 s Verilator, 975 s C++ | `make test` in `.ci/run` |
  | `top_basic` (seed 1) before and after the SECDED encoder and decoder compute their parity from constant masks instead of a loop over every code position | 76.4 s before, 16.3 s after, the same log line for line | the simulator of `make tb-run-top_basic`, run directly |
  | Four-node tests in the CI run, after that change | 146 s (`ring_random_e`) and 197 s (`ring_random_d`), against 411 to 1,059 s of wall time per four-node test in the run before | `make test` in `.ci/run` |
  | Hand-placed rows in the CI run, with the harness from the cache | H1 90 s (2 of 54 C++ files compiled), H2 221 s (4 of 92), H3 67 s (1 of 54), against 1,061 s and 1,827 s for H1 and H2 in the run before | `make mutants` in `.ci/run` |
  | Receive queue proof, passed | 397 s (1,564 s wall-clock) in that release; 16 s (19 s wall-clock) in a run of this release at 8 data slots | `make formal-ring_rx` |

  The new SECDED encoder and decoder were proved equal to the old ones by a
  Yosys miter and `sat` at every data width from 1 to 80 bits and at 120 and
  128 bits, and the decoder also at 512 bits (the encoder at 512 bits did not
  finish), and a random comparison of 20,000 words at 19 widths up to 1,024
  bits found no difference. That check was run by hand and is not in the
  repository.


Every line of `dv/known_failures.txt` is a deliberate test bug.

All 52 long forms (`make test-long`), `throughput` among them, passed on
the final RTL (`make -j3 test-long`, 63 minutes beside the CI run and
layouts).

M156 (a reset value of ones for the valid pipeline inside `ebc_mac_sum`),
which survived the previous release, is killed by `make formal-mac_sum`, which
proves at both tree sizes that the saturation flag rises only for a valid
input since reset.

Deliberate test bugs that are not killed (listed in `dv/known_failures.txt`,
details in `dv/mutants/survivors.rst`):

- M124 and M125 are waived, the two waivers that the table allows. They are
  the faults of M05 and M70 placed again after the control unit was split,
  and each reads one element past a packed port, which gives X in
  four-state simulation and 0 in Verilator. M70 is the fault of M08.
- M16, M21, M26, M27, M31, M40, M80, M99, M130 and M145 are proved
  equivalent by yosys checks that run in `make mutants`, each in under a
  minute. M130 faults the simulation-only shadow of the transmit queue's
  order check. The solver proves M16 and M99, M16 only on the cycles where
  the reorder output is valid. For M40 a second proof by induction shows that
  the channel-order assertion never sees the changed reset value. M145 (a
  logical shift in the rounding of `ebc_mac_sum`) is proved at the
  resampler's and the pfb's sizes.
- M140 (the phase-word decode of a beam bank widened with `||`) survives
  `test-control` `beam_words`, which writes, reads back and lands every word
  of every beam bank of the default build. Every unmapped word is refused
  with PSLVERR and reads 0, so the fault looks masked by the control block's
  address decode, but the bank's read word differs on such a read, so
  the register-matching proof of `make mutants` cannot show it, and no
  sequential proof was made.
- M05, M08, M09, M11, M13, M14, M22, M23, M24, M33, M37, M38, M41, M43, M44, M45,
  M46, M48, M49, M50, M56, M58, M59, M63, M65, M66, M67, M70, M72, M79, M81, M82,
  M84, M85, M91, M96, M134, M139, M158 and H2 can no longer be placed, because their
  lines were rewritten or moved to other files, or (M134) its text stands
  three times in its file and a new port moved its line. Each fault runs again as a new row on
  the line that now does its job, and the old rows stay in the table. M144,
  one of these new rows, does not build, because its sum of a 16-bit and an
  8-bit operand is a width warning that the unit build treats as an error,
  so its fault runs as M148.

Weaknesses found and not fixed:

- Formal: the commit engine proof does not reach five or more commands or a
  target armed a third time, and its counts take 16 free bits.
- Packetizer: each beam bank holds P packets and 2P beats, where P is the
  build's receive queue depth (128 in the default build, 64 in the reduced
  and four-node test builds), so a burst of P packets at a tail fits unread
  when at most one in sixteen is a data unit (`doc/packetizer.rst`). Skip
  headers of the tail's own catch-up do not wait in the receive queue, so
  the bank holds them only while the reader keeps up. No test loads the
  output with dumps and bursts on both engines at once, the unit case
  `beam_burst` runs at the default build's P only, and in the reduced build
  one engine alone has half the room under backpressure that the shared
  region had.
- Ring: a unit held for a packet that arrived before its deadline waits for
  the receive-queue decisions ahead of that packet, which the deadline limit
  does not cover. The tag check blanks and counts any overwritten rows. With
  the deeper receive queue, a run at the default build's largest deadline
  blanked 9 units as tag misses, and deadlines up to 12,000 samples were
  clear (`doc/ring.rst`, Limits).
- Ring: `make model` fails, because `ring_lock`, the pipeline model started
  from a reset, reaches that wait and reads a skew row in the cycle in which
  it is overwritten (5,783,562 states, 50 s). A packet that arrived unlocked
  is dropped in stage 5 and holds the model's single received packet in the
  pipeline, so the packet that holds the other flow's unit 0 waits and the
  scan generates the unit six cycles after its deadline. A copy of
  `ring_pipe` in which every drop takes the five stages, as in the RTL, fails
  the same way, so `ring_pipe` passes only because it drops a packet at the
  pick. The model has no tag check, and its fixed latencies are in cycles of
  64 samples each (`doc/ring.rst`, Findings 4 and 5).
- Ring: a run of forwarded or mismatched packets of one flow replays every
  packet behind the first, so such runs through a node outside the beam go
  about three times slower. No test measures this.
- Ring: every four-node test reads the time base of every node and gives
  the reference model exact arrival counts, and a node that had a core reset
  is read again after it locks. `ring_middle_reset` and
  `ring_middle_reset_midpacket` bring links back before the lock, and a
  packet in that window is accepted only where the outcome does not depend
  on the lock instant. `ring_faults_b` still estimates when skew rows are
  written, with a 100-sample margin around an injection.
- Ring: `ring_lock_loss` relocks a node whose beams run across it, with its
  streams stopped, and moves its time base back by about 100 samples. Its
  links are down from before the relock until its time base has been read
  again, so the deadline check of a packet that arrived while the time base
  was unlocked is still not reached by any test. The engine's catch-up
  state is kept across a relock, and no test shows whether a packet left in
  a catch-up trips the `due_after_catch_a` assertion when it is decided
  again.
- Packetizer: the output tests (`top_output_absorb`, `top_output_ready`,
  `top_output_spec_drop`, `ring_output_ready` and the packetizer cases
  `ready_patterns`, `back_to_back` and `spec_drop_only`) check the output
  against the specification and the model under many TREADY patterns. They
  do not show that a change of the output stage keeps every port equal cycle
  for cycle, which needs an equivalence check of the old and new RTL. The
  top-level tests check that each drop is whole and counted, and only the
  unit cases check that the space left allowed it.
- Packetizer: broken chunks on every stream at once fill the order queue of
  2 x `NumStreams` packets with void entries, so the whole chunk that
  follows on the last stream can be refused and counted, as the drop rules
  allow. The default run of `early_first` shows one such drop.
- Packetizer: the unit case `mixed_load` checks every drop against the drop
  rules from the ports, and drops inside the read window (at most 16 beats)
  cannot be decided there, so they are counted, not judged. The reader's
  turn between the engines and the dump packets is not checked.
- Coverage: Verilator 5.052 never counts an if-arm that ends in a `return`,
  nor the arms of a compare of a loop index with constants, so the
  saturation and clamp arms of the FFT stage, resampler, rotator, beam lanes
  and beam requantizer and the branches of `ebc_counters` show as missed,
  although the tests take them, which the counts of the enclosing blocks
  show. No exclusion is made for them. The functions that run
  only at elaboration (`ebc_mac_sum`, the twiddle step table) show as missed
  lines.
- Ring: `ring_hold_dropped` sends its dropped packets one every 3 cycles,
  because back to back they overflow the receive queue for other flows,
  which the model cannot predict. The unit case `hold_dropped` holds the
  flow's count of waiting packets above zero for the whole wait.
- Ring: `ring_seven_beams_256` bounds the counters of the overload by the
  ring rules instead of predicting them, because the order in which queued
  packets are decided is left open. `ring_random_a` to `_c` draw no late,
  early, mismatch or hop-limit drops, resets or skew-buffer errors.
  `ring_faults_a` to `_c` draw those and a core reset of one node.
  `ring_random_d` resets the ingest and the core of every node in traffic.
  `ring_random_f` injects single- and double-bit errors into the receive
  queues, staging buffers and transmit queues (RAM group 9) of one node in
  traffic, and bounds the error counters from both sides because of the
  15-event backlog (interface specification, Counted events). A row whose
  upstream packet entered the receive queue during the double-bit window is
  accepted as unknown. `ring_unit_carry` runs the ring across a multiple of
  2^28 units.
- Scrubber: a double-bit error in one prototype tap hides a single-bit error
  in a lower tap of the same branch until the next pass.
- Counters: saturation is reached only by forcing the count in the unit test
  (`test-counters`). No top-level test saturates a counter, because every
  counter is 32 bits wide, 0 after a core reset, adds at most one per core
  cycle and cannot be preset over APB, so the first saturation needs
  4,294,967,295 events (9.8 s of chip time), about 140 hours of processor
  time at the tb10 harness's rate. Stale and window drops are given to the
  streams that run at T when they are counted, not by the beat's own count.
- Spectrometer: at N = 8,192 the shortest integration is one frame, so four
  streams dump at the channel rate and take about 25 % of the output. Next to
  ten tail beams, backpressure then drops dump packets (counted).
  `top_spectrometer_ecc` cannot tell which reads met a damaged accumulator
  word, so it bounds the DED count from below by the restarted words and
  accepts a restart at any frame of an integration that overlaps the
  injection.
- Resampler: after a jump, a delay that moves faster than about 0.4 samples
  per sample keeps outputs zeroed until the tap line is full (the
  specification states this). Coefficient phases can sum to 2.4 in
  magnitude, so inputs near full scale can saturate.
- Assertions: Verilator 5.052 is two-state, so `$isunknown` is always false
  there and no `EBC_ASSERT_KNOWN` check can fire in any simulation of the
  project. The gate-level run in Icarus starts from X but has no assertions,
  because they are left out of synthesis.
- Timing: the commit engine's two-stage 64-bit compares and the RAM tile read
  multiplexers with the SECDED decode were timed only before placement, with
  no wire delay.
- Top level: `top_random_f` and `_g` each load the whole resampler table into
  one stream and move its delay over every phase at the largest first
  difference in CI. The other random tests in CI keep the fractional delay
  in a 32-phase band with slow rates. The random tests of
  `ebc_tb_test_random` draw playout delays from 8 to 48, because the tracker
  decides a beat only 8 samples inside the playout. `top_relock` arms and
  relocks on one node only. `ring_lock_loss` checks the ring flows through a
  loss of lock and after a relock. The scoreboard's check that every output follows the landing in
  force for its count was shown to fail on a copy of the model that lands a
  change one frame late and on one that applies it to the neighbouring
  stream (`dv/tb/README.rst`).
