# Ostuni-DSP

Ostuni-DSP is a burst-mode dual-polarization coherent receiver DSP for the
optical line terminal of a 100G/200G coherent PON. It takes DP-QPSK bursts at
25.6 GBaud from up to 256 ONUs, 64 symbols per polarization per 400 MHz
cycle, acquires each burst feed-forward from its 2,048-symbol preamble while
the burst waits in a 160-cycle delay line, and delivers 5-bit LLRs to an
external FEC decoder with one report per grant. The RTL is SystemVerilog for
ASAP7. The product build has P = 64 symbols per cycle and the layout build
P = 8 from the same sources.

## Block diagram

```
 ADC x4 --> frontend --> delay line ---> timing ---> mimo ---> freq ---> carrier ---> demapper --> LLR stream
 (8 bit)   DC, skew,    (burst_seq)    gain,         2x2       NCO       VV, frame      max-log     (AXI4-Stream)
           IQ, AGC          |          Farrow        9 taps     ^         sync, pilots      |
              |             |                         ^  |      | est.      |   |  |        +--> monitor --> regfile --> reports
              +--> detection, context table,          |  +------+           |   |  |                           ^
                   clock line, Stokes solver          +---- tap_update <----+   |  +--> freq feedback          |
                   (live preamble, 2 contexts)             seed, CMA, DD        |                              APB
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

A full run of `.ci/run` from a clean clone with an empty HOME took 15 to 17
minutes on 8 cores. The test command is

```
make lint test elab mutants
```

`.ci/run` installs what the tests need (a Python environment with SciPy in
`build/venv`) and runs that command, the first three targets side by side.
The tools are Verilator 5.052, slang, Yosys with read_slang and a C
compiler. Tests listed in `dv/tests/known_failures.txt` are reported as
KNOWN and do not fail the run. Every such test is a known issue below.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the product build (P = 64) and the layout build (P = 8), waivers with reasons in `rtl/lint/osd_waivers.vlt` |
| `make elab` | Yosys on the layout build: no latch, no initial value, no loop, no undriven or multiply driven net |
| `make test` | model self-test, unit testbenches (Stokes estimator, tap update, carrier recovery), top-level default list at P = 64 and P = 8 |
| `make mutants` | the 30 one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree against its catching test |
| `make test-acq`, `test-penalty`, `test-tracking` | the target runs at P = 64 (not in CI) |
| `make model-stats`, `model-dgd` | reference-model statistics over 20,000 and 1,000 bursts (not in CI) |
| `make synth-p8`, `syn-units`, `pnr`, `synth` | synthesis, per-unit timing and layout (not in CI, see `syn/README.rst`) |

## Features

- Four 8-bit ADC lanes of 2P samples per cycle, per-lane DC removal, per-lane
  fractional deskew, Gram-Schmidt IQ orthogonalization, sub-block power for
  burst detection, and a burst gain measured over 256 symbols and applied at
  the delay-line output.
- Grant queue of 16 with grant validation, report-slot credits, matching in
  symbol time with 16 symbols of tolerance, early, missed, truncated,
  collision and invalid outcomes, a 256-entry ONU context table with
  write-back forwarding, a 160-cycle delay line on one-port RAM with paired
  cycles, and two acquisition contexts with a handover register.
- Clock phase from the clock line of all four Stokes parameters, so it does
  not fade at half-symbol DGD, with context fallback, slow tracking held
  within half a sample, and a 2P-lane cubic Farrow interpolator.
- Stokes estimator on every live sample, cyclic Jacobi in three sweeps with
  mixed-precision CORDICs, inverse Jones seed, eigenvalue-shape confidence
  that rejects line and point clouds, PDL, two jobs in flight, and payload
  windows that yield to preamble jobs.
- 2x2 butterfly equalizer with nine half-symbol taps, seeded with the inverse
  Jones matrix convolved with programmable pre-compensation (matched filter
  and dispersion), delayed block CMA then decision-directed LMS with seed
  epochs, singularity and divergence re-seeding matched to the last healthy
  response.
- Multi-lag fourth-power frequency estimate (lags 1 to 16) and an NCO
  derotating 2P symbols per cycle, applied from window cycle 24, with slow
  tracking from the carrier.
- Viterbi-Viterbi carrier recovery per polarization with continuous
  unwrapping across lanes and cycles, frame sync by differential correlation
  over +/-18 symbols and both polarization orders, quadrant and noise from
  the preamble, pilot-aided slip and order correction, SYNC_FAIL.
- Max-log DP-QPSK LLRs scaled by the per-burst noise, 5-bit saturation, the
  LLR beat layout of the specification with masks, tag and framing.
- Monitor with EVM, SNR, lock, slips, re-seeds, frequency and context
  write-back, and an APB4 register file with a 16-slot report queue.

## Measured results

The figures below were measured at seed 1 on this tree. The target is the
requirements' figure, and the make target named is the one that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Acquisition, DP-QPSK, RTL | at least 99% of 500 bursts at 7 dB | 81.0% (405 of 500), frequency error 507 MHz rms, gain error 0.10 dB rms | `make test-acq` |
| Acquisition, DP-QPSK, model | at least 99% of 20,000 bursts at 7 dB | 83.1% at the register defaults, 98.6% on 1,000 bursts without DGD | `make model-stats` |
| Penalty, DP-QPSK | within 0.6 dB of theory at BER 1e-3 | 0.80 dB (theory 9.80 dB from SciPy) | `make test-penalty` |
| Tracking, 1 Mrad/s | no loss of lock at 8 dB | 4 of 6 bursts, the two losses at DGD 0.46 and 0.49 symbol | `make test-tracking` |
| Latency | fixed, at most 224 cycles | 220 cycles (220 to 221 at a clock phase next to a symbol edge) | `make test` (`smoke`) |
| Seed | normal within 0.5 degrees of eigh, unitary within 8 LSB | 0.24 degrees worst (seed normal) over the committed solver cases, every case within the 8 LSB bound | `make test` (Stokes unit testbench) |
| Default top-level list | every test passes | 16 of 18 at P = 64, 14 of 18 at P = 8 | `make test` |
| Mutants | every mutant killed | 17 killed, 13 survived (listed below), none waived | `make mutants` |
| Timing at P = 8 | 2,500 ps at the slow corner | burst_seq +421 ps, stokes +76 ps, carrier +199 ps, frontend +330 ps, monitor, demapper and regfile met; timing -172 ps before its last edits, not re-run; mimo, freq and tap_update not completed | `make syn-units` (run unit by unit from a wrapper) |

## Known issues

Each line is a test that fails, a target that is missed, or a weakness
found by a probe or by reasoning, with its reason.

- Acquisition misses the 99% target (81% RTL, 83% model). Bursts with DGD
  near half a symbol fail: the seed convolves only the inverse Jones matrix
  with the pre-compensation, so the fourth-power frequency estimate over
  window cycles 1 to 8 sees up to 18% DGD crosstalk and its lag unwrapping
  fails (design-review DR-2 and case R-3). Without DGD the model reaches
  98.6%. The single spectral-peak search suggested by the review was not
  built.
- Penalty misses the 0.6 dB target (0.80 dB).
- Tracking at 1 Mrad/s loses the two bursts with DGD near half a symbol.
- `sync_fail` fails: the test forces failure with `sync_min` 0xFFFF, which
  the specified comparison still passes at 20 dB.
- `gain` fails at P = 64: a -12 dB burst right after a +8 dB burst ends in
  SYNC_FAIL (the model predicts no lock too).
- At P = 8 the Stokes window holds 240 vectors and about a quarter of lens
  preambles are judged LOW_CONFIDENCE at the reset thresholds
  (`min_spacing`, `reset_mid` at P = 8 fail).
- `low_conf` at P = 8: a line-shaped preamble is flagged LOW_CONF, but frame
  sync accepts a wrong placement and the payload moves by one symbol.
- Latency can be 219 or 221 cycles for a burst whose clock-phase estimate
  falls across a symbol edge from the true phase.
- 13 mutants survive (listed with reasons in `dv/tests/known_failures.txt`);
  none is proved equivalent yet and none is waived.
- Timing at P = 8: osd_timing failed by 172 ps (variable shift ahead of a
  multiplier in the clock estimator) and was not re-timed after its last
  edits. osd_mimo, osd_freq and osd_tap_update
  did not finish synthesis on this machine, and the full-size `make synth`
  did not complete. No layout was routed (`make pnr` reached floorplan for
  two units only).
- The lag unwrapping of the frequency estimator has no committed test of
  its own at the range edges (+/-3.2 GHz). Offsets up to +/-2 GHz are
  covered by `acquisition` against the model's true frequency.
- `make elab` runs Yosys on the layout build only. The product build is
  elaborated by both linters.
- A power step after window cycle 0 does not reach the report's COLLISION
  flag, because the handover carries the flag once.
- Not built: DP-16QAM (grants with format 1 are INVALID), radius-directed
  LMS, blind phase search, DGD from the taps, the capture buffer, formal
  proofs and coverage.
