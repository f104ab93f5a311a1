# Ostuni-DSP

Ostuni-DSP is a burst-mode dual-polarization coherent receiver DSP for the
optical line terminal of a 100G/200G coherent PON. It takes DP-QPSK and DP-16QAM
bursts at 25.6 GBaud from up to 256 ONUs, 64 symbols per polarization per 400 MHz
cycle, acquires each burst feed-forward from its 2,048-symbol preamble while
the burst waits in a 160-cycle delay line, and delivers 5-bit LLRs to an
external FEC decoder with one report per grant. The RTL is SystemVerilog for
ASAP7. The product build has P = 64 symbols per cycle and the layout build
P = 8 from the same sources.

## Block diagram

```
 ADC x4 --> frontend --> delay line ---> timing ---> mimo ---> freq ---> carrier ---> demapper --> LLR stream
 (8 bit)   DC, skew,    (burst_seq)    gain,         2x2       NCO       VV, BPS,       max-log     (AXI4-Stream)
           IQ, AGC          |          Farrow,       9 taps,    ^         frame sync,    QPSK and
                            |          trial hold    shift      |         pilots         16QAM
              |             |                         ^  |      | est.      |   |  |        +--> monitor --> regfile --> reports
              +--> detection, context table,          |  +------+           |   |  |                           ^
                   clock line, Stokes solver          +---- tap_update <----+   |  +--> freq feedback          |
                   (live preamble, 2 contexts)          seed, CMA, RDE, DD      |                              APB
 grants --> burst_seq (grant queue, matching, report slots) ---------------------------------------------------+
```

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | ports, grant and burst formats, LLR and report layouts, registers, reset, ordering rules |
| doc/microarchitecture.rst | fixed-point formats, window and sideband, acquisition timeline, latency, one section per unit |
| doc/design_review.rst | design-review findings with their fixes and covering tests |
| doc/verification.rst | test plan |
| doc/reference_model.rst | the C reference model and its statistics |
| sw/osd_regs.h | register header for software |

## Build and test

The test command is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs what the tests need (a Python environment with SciPy in
`build/venv`) and runs that command as one `make -k -j8 -O`, so every target
starts as soon as its inputs exist. The mutant copies need only the
unmutated P = 8 testbenches, so they run while the P = 64 testbench is built
and tested. When `test` and `coverage` run in one make, the P = 8 top-level
list and the P = 8 unit tests run once, on the coverage builds, and their
results count for both targets. Under `make -j` the C++ compiles of all
Verilator builds share the job slots of that make. The tools are Verilator
5.052 with `verilator_coverage`, slang, Yosys with read_slang and a C
compiler. A failing test prints the checks that failed (`checks=a,b`), and
a line of `dv/tests/known_failures.txt` names a test, the checks known to
fail and the reason. A failure is reported as KNOWN, and does not fail the
run, only when every check that failed is listed for its test. Any other
failing check of a listed test fails the run. Every such line is a known
issue below.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the product build (P = 64) and the layout build (P = 8), waivers with reasons in `rtl/lint/osd_waivers.vlt` |
| `make elab` | Yosys on the layout build: no latch, no initial value, no loop, no undriven or multiply driven net |
| `make test` | model self-test, unit testbenches (Stokes estimator, frequency search, tap update with its seed, handover-half, PMD and re-seed benches, carrier recovery, timing PMD estimate, monitor), top-level default list at P = 64 and P = 8, and the twelve tests of `dv/tb/tests_macros.txt` at P = 8 on the layout configuration with the RAM macro models |
| `make tb-p8-macros`, `test-macros-p8`, `tb-p64-macros`, `test-macros-p64` | the top-level testbench built with `OSD_RAM_MACROS` and the macro models of `syn/models`, which load read data on every enabled cycle and are X while idle, and the list `dv/tb/tests_macros.txt` on it; P = 8 runs in `make test`, P = 64 by hand (not in CI) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of the test plan, from the P = 8 top-level default list and the P = 8 unit testbenches built with Verilator coverage; fails below 90% of the lines or of the branches, on a cover point never hit or on a stale exclusion (`dv/coverage/exclusions.txt`), unless listed as known; table and hit counts in `build/cov/summary.txt` |
| `make formal` | SymbiYosys proofs of the burst sequencer's grant order, fill order, head progress and context-table forwarding at reduced sizes (`dv/formal`), each also a concurrent assertion in simulation |
| `make mutants` | the 50 one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree against its catching tests, and the equivalence proofs of the surviving rows at every size; ends with the table's counts (`MUTANT TABLE ...`) |
| `make test-acq`, `test-penalty`, `test-tracking` and `test-acq16`, `test-penalty16`, `test-tracking16` | the target runs of both formats at P = 64 (not in CI) |
| `make test-pdl-long` | eight runs of ten bursts of 4,095 cycles at 3 dB PDL, both formats, with and without rotation, at the tracking points, at high Es/N0 and with `dd_enable` low, at P = 64 (not in CI) |
| `make test-monitor` | monitor estimates of 200 bursts against their bounds at both sizes (not in CI) |
| `make model-stats`, `model-dgd`, `model-stats16`, `model-ber16`, `model-penalty16` | reference-model statistics of both formats (not in CI) |
| `make syn-units`, `syn-hier`, `syn-module`, `synth-p8`, `pnr`, `pnr-report`, `synth`, `netlist-test` | synthesis, per-unit timing, layout and the netlist test (not in CI, see `syn/README.rst`) |
| `make mutant-proofs` | the equivalence proofs of the surviving mutants alone, cuts of the mutated file proved with Yosys SAT or sby (the mutant stage runs them too, see `dv/mutants/README.rst`) |

### CI run time

The top-level testbench used to inline every test into its initial block,
which Verilator turned into one C++ function of about 97,000 lines that
compiled alone for most of each top-level build. Every test task now carries
a `no_inline_task` pragma and is compiled as a function of its own, so the
build spreads over all jobs. The printed lines of the default lists (status
and figures of every test, seed 1) are identical before and after at P = 8
and P = 64. The times before and after are given in the following table.
They were measured on a shared 8-core host at a load of 12 to 22 with an
empty compiler cache, so wall times vary with the load and CPU times compare
better.

| Measurement | Before | After |
|---|---|---|
| `.ci/run`, official run of the previous tree | 3,054 s | not run |
| `.ci/run` of this tree from a clean clone with an empty HOME, shared host | not run | 1,008 s at `-j8` and four mutants at a time, make exit status 0; both default lists 42 of 46 with the four listed failures, 29 of 40 mutant rows killed and the 11 survivors listed |
| `.ci/run` steps from a clean clone, shared host | 80 min, 28 min to the end of lint, test and elab, then 52 min of mutants | 56 min (5,900 s CPU) at half the job counts (`-j4`, two mutants at a time), 44 min to the end of lint, test and elab, mutant stage 22 min beside the P = 64 build and tests; 10,701 checks passed, 10 KNOWN failures, 29 of 41 rows killed with the same survivors as before |
| `make tb-p8 TB_JOBS=4` | 1,908 s, 1,072 s CPU, 2.8 GB peak | 446 s, 344 s CPU, 0.6 GB peak |
| `make tb-p64` | 2,228 s at `TB_JOBS=4`, 1,451 s CPU, 3.5 GB peak | 656 s at `TB_JOBS=3`, 650 s CPU, 1.0 GB peak |
| P = 8 default list, four tests at a time | 57 s | 41 s |
| P = 64 default list, four tests at a time | 611 s, beside a build | 355 s |
| `make lint-verilator`, both sizes | 403 s, one after the other | 100 s, side by side |

Note that the two clean-clone runs do not compare directly. The later one
shared four job slots among all compiles while other work kept the host's
load near 20, and the earlier one started up to 16 compiles at once.

Coverage adds one top-level build (the instrumented P = 8 testbench, about
500 s of Verilator time on a loaded host) and five instrumented unit builds
to CI. The P = 8 tests do not run twice, because with `test` and `coverage`
in one make they run on the instrumented builds only. That build prints the
same TEST, FIGURE and REPORT lines as the plain build for every test of the
default list at seed 1 and takes about 1.6 times its CPU time (74 s against
47 s for the list). The plain P = 8 builds are still made, so the mutant
copies keep their compiler-cache hits. The run of the test command with
coverage is given in the following table.

| Measurement | Result |
|---|---|
| `.ci/run` of commit 7e8419a (coverage, formal placeholder) from a clean clone with an empty HOME, `nice`, shared host at a load of 27 to 49 | not finished within this measurement: started 07:57 UTC, still in the P = 64 build and the mutant stage (5 of 40 rows done) after 5,400 s. The instrumented P = 8 build ended at 5,023 s and the coverage report at 5,376 s (lines 93.8%, branches 96.1% with the exclusions of that commit, 78 checks passed and 12 KNOWN); the plain P = 8 build ended at 4,319 s and elab at 4,546 s. Lint, the unit tests at both sizes and the P = 8 list passed with their known failures, and `formal` failed as a placeholder. On this load the run misses the 30-minute aim and may pass the 120-minute limit |
| `.ci/run` of commit 0379bb4 (lint, test, elab, coverage, formal, mutants) from a clean clone with an empty HOME, host otherwise idle | 1,612 s (26.9 min) wall time; every stage passed with its listed known failures except the mutant stage, where M01 survived unlisted (34 of 35 rows of the stage as expected, 38 KNOWN lines in all); M01 was listed afterwards, and M37's test was changed to the tap-update unit testbench, which kills it (run alone, 201 s); the tree with those two changes was not run through `.ci/run` again |
| `.ci/run` of commit fa92f67 from a clean clone with an empty HOME, host otherwise idle | 1,495 s (24.9 min), make exit status 0; 17,434 checks passed, 22 failed, all 22 among the 38 KNOWN lines; M37 killed by the tap-update unit testbench, M01 reported KNOWN |
| `.ci/run` of commit 75f8fd0 (an earlier tree) from a clean clone with an empty HOME, shared host with one other build at its start | 1,762 s (29.4 min), make exit status 0; 17,419 checks passed and 14 failed, all 14 among the known lines; both default lists 59 of 63; coverage 94.9% of lines and 97.1% of branches; six formal proofs passed; 38 of 48 mutant rows killed, the other 10 proved, waived or listed (M53) |
| `.ci/run` of commit fe2386b (this tree but for README and notes lines) from a clean clone with an empty HOME, host otherwise idle | 2,045 s (34.1 min), make exit status 0; 17,445 checks passed and 14 failed, all 14 among the known lines; both default lists 61 of 65; coverage 94.8% of lines and 97.2% of branches; six formal proofs passed; mutant table 50 rows, 43 killed and 7 proved in the stage, none waived or listed. The run is 4 minutes over the 30-minute aim, and the stages were not timed apart |
| `.ci/run` of commit c88d0f0 (the delay-line, context-forwarding, strobe and reset mends with their tests, known failures per check, the macro build) from a clean clone with an empty HOME, host shared with one helper's P = 8 builds | 1,213 s (20.2 min), make exit status 0; 17,470 checks passed and 15 failed, all 15 among the known lines; both default lists 68 of 72 and the macro list 9 of 12, the failures on the SNR and EVM bound only; coverage 95.3% of lines and 97.7% of branches, 84 of 88 cover points; six formal proofs passed; mutant table 50 rows, 43 killed and 7 proved |
| `.ci/run` of commit 9ca92de (b79fac7 but for one README line: c88d0f0 with the checker's merge function and documents) from a clean clone with an empty HOME, host otherwise idle | 1,067 s (17.8 min), make exit status 0; the same counts as the run of c88d0f0 (17,470 passed, 15 failed, all listed; 68 of 72 at both sizes, macro list 9 of 12, 95.3% and 97.7%, 84 of 88 cover points, six proofs, 43 killed and 7 proved) |
| `.ci/run` of commit 3b29770 (this tree but for this README line and the figures that cite the run: the DC offset of the model, `dc_offset` and `dc_step`, mutant row M59) from a clean clone with an empty HOME, host otherwise idle | 892 s (14.9 min), make exit status 0; 17,480 checks passed and 15 failed, all 15 among the known lines; both default lists 70 of 74 and the macro list 9 of 12, the failures on the SNR and EVM bound only; coverage 95.3% of lines and 97.7% of branches, 84 of 88 cover points; six formal proofs passed; mutant table 51 rows, 44 killed and 7 proved |
| `.ci/run` of commit 4cb8f2d (this tree but for README lines: 3b29770 with the documents that cite its run) from a clean clone with an empty HOME, host otherwise idle | 985 s (16.4 min), make exit status 0; the same counts as the run of 3b29770 (17,480 passed, 15 failed, all listed; 70 of 74 at both sizes, macro list 9 of 12, 95.3% and 97.7%, 84 of 88 cover points, six proofs, 44 killed and 7 proved) |

## Features

- Four 8-bit ADC lanes of 2P samples per cycle, per-lane DC removal, per-lane
  fractional deskew, Gram-Schmidt IQ orthogonalization, sub-block power for
  burst detection, and a burst gain measured over 4 cycles (256 symbols at
  P = 64) and applied at the delay-line output.
- Grant queue of 16 with grant validation, report-slot credits, matching in
  symbol time with 16 symbols of tolerance, early, missed, truncated,
  collision and invalid outcomes, a power step anywhere in a burst reported
  as COLLISION, a 256-entry ONU context table with write-back forwarding, a
  160-cycle delay line on one-port RAM with paired cycles, and two
  acquisition contexts with a handover register.
- Clock phase from the clock line of all four Stokes parameters, with context
  fallback, slow tracking held within half a sample, and a 2P-lane cubic
  Farrow interpolator. First-order PMD (DGD and principal state) from the
  same clock lines, on the clock estimate's CORDIC, ready at t0 + 70.
- Half-symbol trial: a two-cycle snapshot of each preamble is interpolated at
  a fixed cycle and replayed through the equalizer before the burst arrives,
  at shift 0 with the PMD filter of Omega and at the other half-symbol
  position with that of -Omega, and the dispersion of the output power
  summed over both polarizations picks the equalizer's one-sample input
  shift and the seed for the whole burst.
- Stokes estimator on every live sample, cyclic Jacobi in three sweeps with
  mixed-precision CORDICs, inverse Jones seed, eigenvalue-shape confidence
  that rejects line and point clouds (limits per build), PDL, two jobs in
  flight, and payload windows that yield to preamble jobs.
- 2x2 butterfly equalizer with nine half-symbol taps and an input shift,
  seeded with the inverse Jones matrix and the first-order PMD filter
  (a five-tap table indexed by the DGD) convolved with programmable
  pre-compensation (matched filter and dispersion), built by one shared seed
  engine for both halves. Delayed block CMA (loop delay 14 cycles) with a
  fast first phase, radius-directed LMS on DP-16QAM payloads, then
  decision-directed LMS on errors taken at the raw carrier phase (loop
  delay 38 cycles), every step scaled by the burst's PDL estimate. Seed
  epochs on every update and verdict, singularity and divergence re-seeding
  from the last healthy tap set, turned so that its DC response becomes the
  matched Stokes seed's, which keeps the burst's shift, skew and PMD filter.
  Optionally (`offset_seed_enable`) the seed and the clock phase are
  centred on the ONU context's stored frequency offset, with the PMD
  rotation at that offset and the group delay of the pre-compensation
  (DISP_CFG). Each complex product takes three real multipliers, in one lane
  module per output symbol.
- Fourth-power frequency estimate as the peak of the lag-windowed periodogram
  over eight lags (1, 4, 7, 10, 12, 14, 15, 16), on a coarse grid scanned by
  11 shared slots over two cycles and a fine grid, and an NCO derotating 2P symbols per cycle from window cycle 28, with slow
  tracking from the carrier.
- Viterbi-Viterbi carrier recovery per polarization with continuous
  unwrapping across lanes and cycles, frame sync that places each
  polarization on its own over +/-18 symbols with a one-symbol skew delay
  and refuses placements without a clear runner-up margin (line and point
  preambles end in SYNC_FAIL), quadrant and noise from the preamble,
  pilot-aided slip and order correction. On DP-16QAM payloads a 16-phase
  blind phase search (shift-and-add test rotations, one lane module per
  symbol) over a window of up to 31 sub-blocks replaces
  Viterbi-Viterbi, on the same continuous unwrapping.
- Max-log DP-QPSK and Gray DP-16QAM LLRs scaled by the per-burst noise,
  5-bit saturation, the LLR beat layout of the specification with masks,
  tag, format and framing.
- Monitor with EVM and SNR per burst and running (16QAM decisions on
  16QAM data), DGD from the equalizer taps in a shared CORDIC unit, PDL,
  acquisition and tracked frequency, lock, slip, re-seed and error counters
  with clear, a capture buffer of 1,024 symbols per polarization selected by
  ONU, tag, status or software, context write-back, and an APB4 register
  file with a 16-slot report queue.

## Measured results

The figures below were measured at seed 1 (seed 2 for `make model-dgd`) on
this tree unless a row says otherwise. The target is the requirements'
figure, and the make target named is the one that measured it. The RTL
target runs (`make test-acq`, `test-acq16`, `test-penalty`,
`test-penalty16`, `test-tracking`, `test-tracking16` and `test-pdl-long`)
used one product build of commit ec3c735 with its testbench and reference
model, so the per-burst predictions come from the model of the same
settings. That commit holds the PMD estimate valid at t0 + 70, the context
table's order of a write-back and an APB write on one entry, and the tap
update's sign-extended products of the re-seed match, the health check and
the CMA error. Every count, BER and lost burst of these runs is the same as
in the earlier runs on commit 2db7c62, which predate those changes. The
model figures are those of this tree's model.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Acquisition, DP-QPSK, RTL | at least 99% of 500 bursts at 7 dB | met: 99.6% (498 of 500) without a slip; the model predicts 499 and agrees on 499; frequency error 2.4 MHz rms, gain error 0.10 dB rms; the test fails on the latency of one burst (see the known issues) | `make test-acq`, seed 1, ec3c735 |
| Acquisition, DP-QPSK, model | at least 99% of 20,000 bursts at 7 dB | met: 99.27% (19,853 of 20,000); 97.35% in the worst DGD decile; 93.6% of 1,000 bursts at half-symbol DGD with an even split (`make model-dgd`, seed 2), where the normal of the Stokes fit loses 60 | `make model-stats` |
| Acquisition, DP-16QAM, RTL | at least 99% of 500 bursts at 14 dB | met: 99.8% (499 of 500) without a slip; the model predicts 500 and agrees on 499; frequency error 1.6 MHz rms, gain error 0.06 dB rms | `make test-acq16`, seed 1, ec3c735 |
| Acquisition, DP-16QAM, model | at least 99% of 20,000 bursts at 14 dB | met: 99.96% (19,992 of 20,000); 99.90% in the worst DGD decile | `make model-stats16` |
| Penalty, DP-QPSK | within 0.6 dB of theory at BER 1e-3 | at the measurement conditions of the interface specification (section 12, Penalty row: nominal level over a 1 LSB floor, random polarization, +/-2 GHz, 500 kHz, DGD up to 0.25 symbol, 340 ps/nm with PRECOMP, no PDL, 128-cycle bursts of one ONU with 32-cycle guards), eight bursts per point; met: 0.576 dB (theory 9.80 dB); BER 4.4e-3, 1.6e-3, 4.4e-4 and 1.1e-4 at 9 to 12 dB; the model gives 0.51 dB (`make model-penalty`) | `make test-penalty`, seed 1, ec3c735 |
| Penalty, DP-16QAM | within 1.0 dB of theory at BER 1e-3 | at the same conditions with DP-16QAM bursts, eight bursts per point; 1.77 dB (theory 16.54 dB), BER 6.1e-3 at 16 dB to 2.2e-4 at 20 dB; the model gives 1.74 dB at the same conditions (`make model-penalty16`) | `make test-penalty16`, seed 1, ec3c735 |
| Tracking, DP-QPSK, 1 Mrad/s | no loss of lock at 8 dB | met: 50 of 50 bursts of 4,095 cycles held lock with no slip run, BER 7.8e-3 to 1.0e-2 (8.7e-3 over all bursts) | `make test-tracking`, seed 1, ec3c735 |
| Tracking, DP-16QAM, 1 Mrad/s | no loss of lock at 15 dB | 45 of 50 bursts held lock; three lost it at DGD 0.39 to 0.49 symbol with 54 to 68 reported slips, as the model receiver does, and two (DGD 0.45 and 0.49) had a slip run without a reported slip where the model receiver holds | `make test-tracking16`, seed 1, ec3c735 |
| Long bursts at 3 dB PDL | none of its own, each burst held to its end | 10 bursts of 4,095 cycles per test: DP-QPSK held 9 of 10 at 8 dB (`pdl_long`), 9 of 10 under rotation (`pdl_long_rot`), 10 of 10 at 20 dB (`pdl_long_high`) and 10 of 10 with `dd_enable` low (`pdl_long_cma`); DP-16QAM held 8 of 10 at 15 dB (`pdl_long16`), 6 of 10 under rotation (`pdl_long16_rot`), 7 of 10 with `dd_enable` low (`pdl_long16_cma`) and 9 of 10 at 22 dB under rotation (`pdl_long16_high_rot`); the model receiver loses every lost burst except that of `pdl_long_rot` | `make test-pdl-long`, seed 1, ec3c735 |
| Monitor estimates | every estimate within the specification's bounds on at least 95% of 200 bursts | P = 64: 113 of 200 within every bound (DGD 197, PDL 200, both frequencies 200, SNR and EVM 114); P = 8: 108 of 194 (DGD 193, PDL 194, frequencies 184 and 185, SNR 114); DGD error 0.041 symbol rms | `make test-monitor` |
| Latency | fixed, at most 224 cycles | 224 cycles for every symbol of every delivered burst of both formats, measured at the receiver's symbol position; a burst delivered on the grid one sample off its true centre reads 224 to 225 against the true centre (one burst of `make test-acq`, clipped bursts of `gain_high`, see the known issues) | `make test` (every top-level test) |
| Seed | normal within 0.5 degrees of eigh, unitary within 8 LSB | 0.24 degrees worst (seed normal) over the committed solver cases, every case within the 8 LSB bound | `make test` (Stokes unit testbench) |
| Default top-level list | every test passes | 70 of 74 at P = 8 and 70 of 74 at P = 64 (seed 1, `.ci/run` of commit 3b29770): `monitor_short` fails on the SNR and EVM bounds (and at P = 8 one burst on its frequency) and `qam_clean`, `qam_mixed` and `qam_same_onu` on the SNR bound, all listed with the check `snr_evm_bound` and passing every other check; the DC removal tests `dc_offset` and `dc_step` joined the list and pass at both sizes; the macro list (`make test-macros-p8`) passes 9 of 12, the same three DP-16QAM tests failing on the SNR bound only | `make test` |
| Mutants | every mutant killed | 51 rows: 44 killed (M02, M03, M11, M31 and M44 re-pointed to their moved lines with the same faults; M59, the reported sign fault of the DC loop, by `dc_step`) and 7 proved equivalent in the stage (M14, M23, M27, M36 and M40 at P = 8 and 64, M18 and M38 at P = 8), none waived or listed; M04 killed only through the monitor unit testbench's check of the internal quotient, M53 by the re-seed unit testbench, M24 by `smoke` although its proof ends equivalent; M19, M20 and M33 back as M55 to M57 (killed); M25, M39, M41 and M43 have no row, because slang rejects their faults at every supported P | `make mutants` (`.ci/run` of commit 3b29770) |
| Coverage | 90% of the RTL's lines and branches, the test plan's cover points | lines 95.3% (6,765 of 7,097) and branches 97.7% (1,453 of 1,487) of `rtl/` at P = 8, after 151 line and 79 branch exclusions with their reasons; 84 of 88 cover points hit, the 4 others listed as known (`.ci/run` of commit 3b29770); the monitor and re-seed unit testbenches are not in the coverage build | `make coverage` |
| Timing at P = 8 | 2,500 ps at the slow corner | every unit timed whole: timing +95 ps; monitor +167 ps; demapper +694 ps; sequencer +417 ps; front end +370 ps; regfile +680 ps (with QAM_CFG); stokes +76 ps (earlier tree); frequency estimator +270 ps; tap update +637 ps after its timing change (-473 ps before, `make syn-hier`, short ABC script); equalizer +1,141 ps after its tap-path change and carrier recovery +606 ps (`make syn-hier`, short ABC script) | `make syn-units`, `make syn-hier` |
| Synthesis at P = 64 | cell count, area and slack | whole design not obtained: the split of `osd_top` with shared instance modules takes 1.47 GB at P = 64 (it crashed above 8.37 GB before); from it the regfile gave 30,612 cells and +680 ps, the monitor 89,166 cells and -18 ps, the sequencer (before its macro-control change) -7,707 ps, the equalizer (9.6 million cells) and frequency estimator (8.1 million) were mapped but OpenSTA ran out of memory, the Stokes estimator stopped in Yosys under the 7 GB cap, and four units were not run (`make synth SYNTH_UNITS=...`, `syn/README.rst` 6.6); per unit through its flat-port wrapper, regfile 30,856 cells, 4,653 um2, setup +669 ps, hold +84 ps; monitor 89,020 cells, 23,317 um2 with 48 RAM macros, setup +138 ps, hold +37 ps; sequencer 83,113 cells, 122,816 um2 with 322 RAM macros, setup +250 ps flattened below the unit and -189 ps mapped module by module (an input path through the detector), hold +38 ps, after the delay-line and snapshot macro controls were registered per group (-7,673 ps before, unbuffered nets to the macro enables); demapper stopped by hand after 67 min in ABC; the seven large units have no wrapper and were not run | `make synth`, `make synth SYNTH_WRAP=1` |
| Layout at P = 8 | every net routed, no DRC violation, no negative setup or hold slack at either corner | not met: ten lane blocks signed off (`osd_timing_farrow_lane`, `osd_stokes_lane`, `osd_fe_deskew_lane`, `osd_fe_iq_lane`, `osd_freq_nco_lane`, `osd_demapper_lane`, `osd_car_bps_lane`, `osd_car_vv_lane`, `osd_car_derot_lane`, `osd_car_sync_lane`, 2,729 to 24,683 cells, worst setup +446.9 ps and hold +10.9 ps, `syn/README.rst` section 5.3); register file and sequencer out of memory in the detailed router; demapper stopped in the clock tree step on hold; two runs without a final report; eleven blocks not run | `make pnr PNR_UNITS=<block>`, `make pnr-report` |
| Netlist test | the synthesized netlist passes one top-level test and, started from X in Icarus, leaves reset with every control output known | register file at P = 8 only, the flow's synthesized netlist, with a unit test (not a top-level test): every control output known in and after reset, and the directed test passes (reset values, strobes, errors, counters, context wait); no top-level netlist: P = 8 is the smallest build of `osd_top`, about 6.84 million cells, which Icarus would need about 54 GB to compile and about 15 s per cycle to run (scaled from the register file netlist, `syn/README.rst` section 7.1) | `make netlist-test` |

## Known issues

Each line is a test that fails, a target that is missed, or a weakness
found by a probe or by reasoning, with its reason.

- DP-QPSK acquisition meets the 99% target in the RTL, 99.6% of 500 bursts
  (`make test-acq`, seed 1, commit ec3c735), but the test fails on one
  burst at DGD 0.345 symbol, delivered LOCKED without a slip on a grid
  about one sample (half a symbol) from the model's clock phase, so 224 to
  225 cycles after the true centre.
  The grid one sample off is allowed only near half a symbol of DGD. The
  model acquires 99.27% of 20,000 bursts (`make model-stats`, seed 1) on
  this tree's model.
- DP-16QAM acquisition meets the 99% target in the RTL, 99.8% of 500 bursts
  (`make test-acq16`, seed 1, commit ec3c735), against 94.4% before the
  PMD estimator, and the model acquires 99.96% of 20,000 bursts
  (`make model-stats16`, seed 1).
  This line is kept because the earlier miss was listed here.
- DP-16QAM tracking misses its target after two attempts: 45 of 50 bursts
  of 4,095 cycles held lock at 1 Mrad/s and 15 dB (`make test-tracking16`,
  seed 1, commit ec3c735), on this tree as on the tree before the PMD
  estimator, against 20 of 50
  before the second attempt. That attempt shortened the decision-directed
  loop to 44 cycles and doubled its step (`dd16_shift` 9, lag 0.046 rad),
  and this tree's loop of 38 cycles with the PDL step scale and the PMD seed
  did not change the count.
  Three of the five lost bursts lose lock at DGD 0.39 to 0.49 symbol with
  54 to 68 reported slips, as the model receiver does, and two at DGD 0.45
  and 0.49 have a slip run without a reported slip where the model receiver
  holds. The model receiver holds 48 of 50 on tuning seeds. A
  radius-directed error through the payload was tried in the model and
  loses lock in nearly every burst, because it leaves the row phases free.
- DP-16QAM penalty misses the 1.0 dB target after three attempts: 1.77 dB
  (`make test-penalty16`, seed 1, commit ec3c735), 1.90 dB on the tree before the PMD estimator and
  2.09 dB before the shorter loop delay. The model gives 1.74 dB on this
  tree (`make model-penalty16`) and attributes the rest to the receiver
  floor below (at the penalty test's conditions the ADC floor, dispersion
  left by the nine taps, phase noise and DGD, in that order).
- Receiver floor. The effective SNR at the carrier output saturates near
  17 dB at Es/N0 20 dB and 19.7 dB at 30 dB in the acquisition channel, in
  the model as in the RTL. The model attributes the excess noise to the ADC
  floor with the 15 dB power spread (about 40%), DGD tap convergence within
  a 128-cycle burst (32%), dispersion (15%), phase noise (7%) and the cubic
  Farrow interpolator (8%); nine taps are not the limit (a least-squares
  fit reaches 29.2 dB). The reference model section 7.7 gives the study.
  Because of it `qam_clean`, `qam_mixed` and `qam_same_onu` fail on the
  SNR bound only (design-review R-15), and `monitor_short` fails on the SNR
  and EVM bounds at both sizes (17 of 20 bursts within every bound, 19
  required). The lower bound of the interface specification (9.4) is an
  ideal-channel allowance: in the channel of `monitor_short` only 83% of
  the model receiver's bursts lie within it (3,120 model bursts, tuning seed
  141), which predicts the 17 of 20 seen. A bound that adds the receiver
  floor was derived from the model but not adopted. At the DP-QPSK
  acquisition point the reported SNR and EVM exceed the upper bound
  instead. In 20 bursts at Es/N0 7 dB at P = 64 the reported SNR was 6.9 to
  7.9 dB, with 10 bursts above the 7.5 dB bound on the SNR and 12 on the
  EVM (`make tb-p64`, then `build/tb_p64/Vosd_tb_top +test=acquisition
  +bursts=20 +seed=7`, seed 7 chosen for this probe). The preamble CMA sets
  the output power of signal and noise together to that of the
  constellation, so the gain of the signal stays below one, and the EVM
  against fixed decision levels reads about 10 log10(1 + SNR) rather than
  the SNR. This follows from the CMA's fixed point and the figures of the
  probe; the equalizer's output gain itself was not measured. The running
  values were not read in that probe. At P = 8 one burst of
  the test (7.4 dB, DGD 0.497 symbol) also misses both frequency estimates
  by 0.052 turn per symbol, which was not investigated. `make test-monitor`
  was not rerun on this tree.
- Clipped bursts. Above the usable input range (+16 to +20 dB) the burst
  gain is measured on the clipped samples, as the front-end section states,
  so it is 1.4 to 4.1 dB above the gain of the unclipped signal. Clipping
  also moves the clock line, and the model takes the wrong half symbol on
  about a third of +20 dB bursts with small DGD (a probe of 40 bursts
  outside the project). The design does the same, so such a burst is
  delivered on a grid one sample off the true centre (`gain_high`, latency
  figure 224 to 225 at P = 64).
- Loop margins (design-review R-11, R-12, R-27, R-29). The decision-directed
  error is taken at the raw carrier phase (loop delay 38 cycles) and every
  step is scaled by the burst's PDL estimate, so every loop that runs
  through the payload keeps a margin of at least 1.25 at 3 dB PDL by the
  loop model of the tap-update section. The CMA over the preamble keeps a
  margin of 0.99 (0.86 to 0.90 with a low PDL estimate), below 1.25, after
  two attempts: a step of 3/4 from window cycle 14 loses acquisitions at
  3 dB PDL in the model (reference model 7.16, tuning seeds 104 and 114).
  Closed for only 18 cycles, it grows by at most 14% and does not diverge.
  One scale for both principal states halves the gain of the weak state
  at 3 dB PDL and doubles its lag under rotation (R-27). `make
  test-pdl-long` (seed 1, 10 bursts of 4,095 cycles at 3 dB PDL, commit
  ec3c735, the same figures as on 2db7c62): `pdl_long_high` (DP-QPSK at 20 dB) and `pdl_long_cma` hold 10
  of 10 bursts with no re-seed and no bit error, where the earlier tree lost
  5 of 10 with 9 re-seeds. The DP-16QAM tests hold 8 of 10 at 15 dB
  (`pdl_long16`), 6 of 10 under rotation (`pdl_long16_rot`, 5 re-seeds on
  three lost bursts on ec3c735, and 16 re-seeds, 13 on one burst, with the
  same 6 of 10 held in a run of commit a46a5e1's RTL, see the verification
  plan section 7.12), 7 of 10 with `dd_enable` low (`pdl_long16_cma`) and 9
  of 10 at 22 dB under rotation (`pdl_long16_high_rot`), and the model
  receiver loses every one of those bursts as well. At 8 dB (`pdl_long`,
  `pdl_long_rot`) 9 of 10 are held, and each test loses one burst to a
  reported slip. The model receiver holds the lost burst of `pdl_long_rot`.
- The CMA on the preamble leaves the signal gain below one in noise (0.95 at
  14 dB), and DP-16QAM decisions use fixed levels until decision-directed
  LMS has converged (design-review R-14).
- At P = 8 the blind phase search window is capped at two sub-blocks on each
  side by the one cycle of look-ahead (design-review R-13), so the layout
  build's DP-16QAM acquisition is lower.
- The blind phase search is still large. Its test rotations are now
  shift-and-add sums and its distances take one adder and a folded squarer,
  bit-exact with the model, which cut the module from 220,268 to 187,002
  cells and from 32,315 to 26,779 um2 at P = 8 (`make syn-module
  SYN_MODULE=osd_car_bps SYN_FAST=1`). An L1 distance was measured in the
  model on tuning seeds 101 to 103 and not adopted, because it lost two
  acquisitions of 2,000 at 14 dB (reference model 7.17). The whole carrier
  unit has no figure after the change: its run stopped at the 5,400 s limit
  on a loaded host.
- The frequency estimator scans its coarse grid with 11 shared slots over
  two cycles, the smallest parallelism that keeps the NCO valid at window
  cycle 28, and its derotation reuses the coarse products. The estimate is
  bit-exact with the model. Its synthesis after the change was not run to
  the end, and by a per-multiplier estimate most of the unit's cells are the
  512 lag-product multipliers, so the saving is likely well under 10%.
- Every unit with per-lane work now places lane modules: the equalizer,
  the frequency estimator, the carrier (blind phase search, frame sync,
  Viterbi-Viterbi, derotation, error path, quadrant and noise blocks), the
  timing unit (interpolator, Gardner detector, clock-line products), the
  Stokes estimator, the front end (DC, skew, IQ, sub-block power), the
  demapper and the tap gradient. Each move was checked bit-exact against
  the default list at P = 8 (seed 1). The synthesis flow now reads with
  slang's instance caching, so a lane module is mapped once
  (`make syn-share-check` proves a shared module equal to one read per
  instance). The gradient lane (97,730 cells at P = 8) is large for a lane
  module and was not narrowed. No unit's `make syn-hier` figure was taken
  after its lane modules, because the synthesis lock of the shared host was
  busy.
- The seed and the clock phase can be centred on the ONU context's stored
  offset (design-review DR-17, `offset_seed_enable`, clear at reset, and
  DISP_CFG). At half a symbol of DGD with an even split the model gives
  DP-QPSK 88.8% and 90.0% at +2 and -2 GHz without the correction and
  95.0% and 96.0% with the burst's own offset stored (reference model 7.13,
  tuning seed 113). A stale offset is harmful: a -2 GHz burst with +2 GHz
  stored acquires 33.6% (the same runs), which is why the correction is
  off at reset. The first burst of an ONU after reset, and a burst
  less than about 184 cycles after the end of the previous burst of its
  ONU, take no or an older entry (R-35). A weak-line burst takes the
  written-back clock phase without a step, which is off by the group delay
  when the writing burst applied none (R-33). `offset_seed` checks the
  group-delay step of second bursts at P = 64 (0.120 to 0.159 symbol
  against 0.1395), but at its 20 dB it cannot tell a missing rotation, and
  the step at P = 8 is only 0.002 symbol. No directed case covers the wrap
  of the stepped phase (R-37).
- The PMD estimate takes the cross entry of the quadrature line matrix from
  the upper product only. With 340 ps/nm of dispersion this biases the
  principal state by about 9 degrees on noiseless bursts, where an entry
  averaged over both adjacent products leaves about 4 degrees (reference
  model 7.11). Not changed in this tree.
- At P = 8 neither trial score picks the half reliably at 7 dB (27% to 32%
  wrong half in the model), and the model acquires only a few percent of
  P = 8 bursts at the DP-QPSK acquisition point. The targets apply to the
  product build.
- A mid-burst re-seed loads the last healthy tap set, turned so that its DC
  response becomes that of the matched Stokes seed, which also undoes the
  flat mixing that a degraded set had taken on. Only a re-seed within about
  20 cycles of the handover load, before the first healthy tap set is
  kept, still uses the centred seed, which loses a skewed-half burst after
  a turn of the principal states. The turn costs two tap sets of
  1,152 flip-flops and 66 multipliers of its own (32 for the taps, 34 for
  the inverse of the DC response), and it has not been synthesized.
- The carrier takes quadrant and noise over window cycles 28 and 29 only,
  because the NCO is valid from cycle 28 and later results would miss the
  first payload beat.
- A degenerate payload Stokes window is kept out of re-seeding but has no
  report field or flag.
- The half-symbol trial at P = 8 scores about seven lanes per polarization
  and snapshot cycle, so it is much noisier than at P = 64.
- Mutants. Every row of the table is killed or proved, and none is waived
  or listed. Three rows rest on a single narrow check: M04 (the EVM
  divider's range check) cannot be seen at the monitor's ports for any
  legal burst and is killed only by the monitor unit testbench's read of the
  internal quotient q, which the specification defines; M57 (the DGD
  CORDIC, back from M33) is killed by one burst of `monitor_dgd`; and M24 is
  killed by `smoke` only because the Verilator build does not leave its
  out-of-range write without effect, while its proof shows it equivalent.
  M25, M39 and M41 (out-of-range lane loops) and M43 (an inverted
  elaboration check) have no row, because their faults stand on generate
  loops or checks that slang rejects at every supported P. The proofs are
  cuts of the mutated file (block cuts with SAT, state cuts with sby
  k-induction), built by the script from both copies, which stops when the
  cut's assumptions no longer hold in the RTL.
- Timing at P = 8. The tap update, the equalizer and the carrier recovery
  were timed with `make syn-hier`, which maps each submodule on its own and
  reads about 75 to 110 ps more pessimistic than a flattened run on the
  sequencer, and the last two and the changed tap update with the short ABC
  script, whose error on the sequencer was over 300 ps. Their slacks are
  estimates. osd_stokes was timed on an earlier tree, and no layout was
  routed.
- `make synth` has not passed. It now times each unit bottom-up (each
  module timed alone and replaced one level up by its extracted timing
  models, `syn/README.rst` section 2.2), which at P = 8 gave the same worst
  setup and hold slack as whole-unit timing on the register file, demapper,
  monitor and sequencer (hold 1 ps lower on the demapper). It has not been
  run at P = 64, so the front end, timing unit, frequency estimator,
  equalizer and tap update have no full-size slack yet, a unit's top module
  may approach the 7,200 s limit (the sequencer took 412 s bottom-up at
  P = 8 against under 20 s whole), and Yosys still stops on the carrier (its frame sync holds 78,439 RTL cells in its own
  body at P = 64). The sequencer (-228 ps, an input path through the
  detector into the context entries), the Stokes estimator (-35 ps) and the
  monitor (-18 ps) still fail at P = 64 as mapped by `make synth`. The
  timing unit, front end and tap update carry pipelining changes made for
  P = 64 (per-group copies of lane broadcasts, carry-save CORDIC stages, a
  banked regression store, earlier seed and scale selects), whose P = 64
  slack has not been measured by a `make synth` run.
- `make pnr` now lists every unit (`syn/README.rst` section 5.3) and fails.
  Of its 26 blocks, ten lane blocks are signed off, three fail, two runs
  left no final report and eleven were not run. The register file and the sequencer, after the clock
  pin and hold-buffer settings, pass the clock tree step and the global
  route with positive slack (+61.5/+23.7 ps and +25.3/+0.2 ps setup/hold,
  worst over both corners), but the detailed router ran out of memory on
  both under the 11 GB cap. Its memory grows with die area, not cell count
  (about 0.5 GB plus 0.75 MB per um2 of die); a higher core utilization
  would shrink the register file's die but has not been run, and the
  sequencer's die would still need about 13 GB (`syn/README.rst` 5.1). The demapper
  with its eight lane blocks as macros stops in the clock tree step: input
  registers fail hold by up to 800 ps at the fast corner against about
  600 ps of clock latency in a core sized by the macros, and hold repair
  reaches the resizer's buffer limit (RSZ-0060). The monitor and the
  remaining logic of the seven large units were not run, nor were the lane
  blocks `osd_freq_lane`, `osd_mimo_lane` and `osd_tap_grad_lane` (73,000 to
  111,000 cells each, past what the router fits here in the session); the
  runs of `osd_timing_line_lane` and `osd_car_err_lane` left no final
  report.
- The netlist test runs the register file netlist with a directed test of
  that unit. The requirement asks for one top-level test on the synthesized
  netlist. No top-level netlist has been synthesized, Icarus would need more
  memory than the host has for one at P = 8, the smallest build, and the
  top-level testbench needs DPI-C, which Icarus does not take.
- `make elab` runs Yosys on the layout build only. The product build is
  elaborated by both linters.
- Formal proofs (`make formal`) cover the sequencer's grant order, fill
  order, head progress (bounded, 10 cycles), context-table forwarding and
  the rule that a start at legal spacing always finds a free acquisition
  context (k-induction at depth 4 over the context logic at P = 8, with the
  Stokes result by t0 + 150 and window cycle 0 between t0 + 152 and t0 + 168
  assumed). The report bound at the product's 16 slots is proved by
  `fill_slots`, which takes about 506 s and is therefore run only on
  request (`make formal FORMAL_PROOFS=fill_slots FORMAL_TIMEOUT=1200`), not
  in CI.
- Cover points never hit (`make coverage`, seed 1): 4 of 88, each listed in
  `dv/tests/known_failures.txt` as `cover:<name>`. They are a capture read
  while a burst is live, a sequencer and a monitor fill in one cycle, and
  two re-seed cases (no stored healthy response, a load before the
  payload). The reservation in the cycle a report leaves is hit once, by
  `ctx_fwd_writeback` through the sink's random backpressure at seed 1, and
  no test aims at it.
- Coverage is measured at P = 8 only. The lines of the Stokes estimator are
  at 79.7%, because the generated PDL table is counted entry by entry and
  the tests reach the entries up to 3 dB only.
- Verilator 5.052 does not count an `if`, `else` or case arm that ends in a
  `return`, so such arms are excluded by one rule of
  `dv/coverage/exclusions.txt` and are not measured.
- After a one-cycle reset the front end's first samples carry the DC and
  IQ corrections from before the reset, because its sample registers have
  no reset, and the cleared DC and IQ loops integrate them. In a scratch
  sweep at P = 8 (one-cycle against two-cycle resets at every cycle of a
  two-burst run) the live samples of the next bursts differed by a few LSB
  for up to about 450 cycles, and one report word by one LSB, while every
  burst was OK and LOCKED without bit errors. No port or checker shows a
  fault, and it was left as it is, because clearing these registers costs
  a reset on every sample of the front end.
- DC removal is checked at the top level by `dc_offset` (static ADC
  offsets of up to 38 LSB at the reset values) and `dc_step` (steps of up
  to 72 LSB at `dc_shift` 4, and a cleared `dc_enable`). `dc_offset`
  catches a residual offset of about 0.75 LSB per lane or more (scratch
  runs at P = 8, seed 1), and `dc_step`, which has no SNR check, only a
  larger one. Neither catches a loop that settles more slowly than
  specified and leaves less than that after 8 time constants, the raising
  of shifts below 4, the loop's 5-cycle delay or an offset that changes
  within a burst (verification plan 3 and 7.14).
- At `dc_shift` 4 the DC loop, as specified, also follows the signal's own
  low-frequency content. With no ADC offset, the reported SNR of DP-QPSK
  bursts at Es/N0 20 dB lay 0.6 to 1.9 dB below the model receiver's at
  P = 8, and at P = 64 within the spread seen at the reset value (a scratch
  run of `dc_step` with zero offsets, seed 1, 11 bursts at each size). The
  reset value of 12 shows no such loss. The front-end specification does
  not state this cost.
- An ADC offset step on an idle line places one unmatched burst start,
  because the residual is power to the detector until the DC loop has
  followed it. A grant accepted while that power is still above DET_OFF
  has the start held against it and is reported EARLY. No document states
  this, and `dc_step` accepts each grant at least 80 cycles after a step.
- No top-level test drives an IQ imbalance or a lane skew, so the IQ loop's
  convergence to a real imbalance and the skew interpolator's weights are
  not checked against the model. A sign fault in the IQ loop's gamma update
  was tried on a copy at P = 8 (seed 1): `smoke` and `gain` pass with it,
  and `qam_clean` (bit errors), `dc_offset`, `dc_step` and `acquisition`
  fail.
