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
           IQ, AGC          |          Farrow,       9 taps,    ^         sync, pilots      |
                            |          trial hold    shift      |                   |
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

A run of `.ci/run` from a clean clone with an empty HOME reached the end of
lint, elab and test in about 22 minutes on a shared 8-core machine. Its
mutant stage, now 34 rows, was not timed to its end. The test command is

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
| `make test` | model self-test, unit testbenches (Stokes estimator, frequency search, tap update, carrier recovery), top-level default list at P = 64 and P = 8 |
| `make mutants` | the 30 one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree against its catching test |
| `make test-acq`, `test-penalty`, `test-tracking` | the target runs at P = 64 (not in CI) |
| `make model-stats`, `model-dgd` | reference-model statistics over 20,000 and 1,000 bursts (not in CI) |
| `make syn-units`, `syn-module`, `synth-p8`, `pnr`, `synth` | synthesis, per-unit timing and layout (not in CI, see `syn/README.rst`) |
| `make mutant-proofs` | equivalence proofs of surviving mutants with eqy (not in CI, see `dv/mutants/README.rst`) |

## Features

- Four 8-bit ADC lanes of 2P samples per cycle, per-lane DC removal, per-lane
  fractional deskew, Gram-Schmidt IQ orthogonalization, sub-block power for
  burst detection, and a burst gain measured over 256 symbols and applied at
  the delay-line output.
- Grant queue of 16 with grant validation, report-slot credits, matching in
  symbol time with 16 symbols of tolerance, early, missed, truncated,
  collision and invalid outcomes, a power step anywhere in a burst reported
  as COLLISION, a 256-entry ONU context table with write-back forwarding, a
  160-cycle delay line on one-port RAM with paired cycles, and two
  acquisition contexts with a handover register.
- Clock phase from the clock line of all four Stokes parameters, with context
  fallback, slow tracking held within half a sample, and a 2P-lane cubic
  Farrow interpolator.
- Half-symbol trial: a two-cycle snapshot of each preamble is interpolated at
  a fixed cycle, replayed through the seeded equalizer at both half-symbol
  positions before the burst arrives, and the constant-modulus dispersion
  over every clean lane picks the equalizer's one-sample input shift for the
  whole burst.
- Stokes estimator on every live sample, cyclic Jacobi in three sweeps with
  mixed-precision CORDICs, inverse Jones seed, eigenvalue-shape confidence
  that rejects line and point clouds (limits per build), PDL, two jobs in
  flight, and payload windows that yield to preamble jobs.
- 2x2 butterfly equalizer with nine half-symbol taps and an input shift,
  seeded with the inverse Jones matrix convolved with programmable
  pre-compensation (matched filter and dispersion), delayed block CMA with a
  fast first phase, then decision-directed LMS, seed epochs, singularity and
  divergence re-seeding matched to the last healthy response and centred on
  each path's tap energy.
- Fourth-power frequency estimate as the peak of the lag-windowed periodogram
  over eight lags (1, 4, 7, 10, 12, 14, 15, 16), on a coarse and a fine grid,
  and an NCO derotating 2P symbols per cycle from window cycle 28, with slow
  tracking from the carrier.
- Viterbi-Viterbi carrier recovery per polarization with continuous
  unwrapping across lanes and cycles, frame sync that places each
  polarization on its own over +/-18 symbols with a one-symbol skew delay
  and refuses placements without a clear runner-up margin (line and point
  preambles end in SYNC_FAIL), quadrant and noise from the preamble,
  pilot-aided slip and order correction.
- Max-log DP-QPSK LLRs scaled by the per-burst noise, 5-bit saturation, the
  LLR beat layout of the specification with masks, tag and framing.
- Monitor with EVM, SNR, lock, slips, re-seeds, frequency, applied clock
  phase and polarization skew in the report, context write-back, and an
  APB4 register file with a 16-slot report queue.

## Measured results

The figures below were measured at seed 1 on this tree unless a row says
otherwise. The target is the requirements' figure, and the make target named
is the one that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Acquisition, DP-QPSK, RTL | at least 99% of 500 bursts at 7 dB | 93.0% (465 of 500) without a slip; the reference model predicts 469 and agrees on 488; frequency error 158 MHz rms, gain error 0.10 dB rms (was 81.0%) | `make test-acq` |
| Acquisition, DP-QPSK, model | at least 99% of 20,000 bursts at 7 dB | 94.3% (18,857 of 20,000); 71.8% in the worst DGD decile; 58.8% of 1,000 bursts at half-symbol DGD with an even split (`make model-dgd`) | `make model-stats` |
| Penalty, DP-QPSK | within 0.6 dB of theory at BER 1e-3 | 0.82 dB (theory 9.80 dB from SciPy); the model's budget is 0.78 dB, of which 0.34 dB is not attributed | `make test-penalty` |
| Tracking, 1 Mrad/s | no loss of lock at 8 dB | 50 of 50 bursts of 4,095 cycles held lock with no slip run, BER 9.0e-3 over 52 million bits (measured before the monitor was merged) | `make test-tracking` |
| Latency | fixed, at most 224 cycles | 224 cycles for every symbol of every delivered burst, measured at the receiver's symbol position | `make test` (every top-level test) |
| Seed | normal within 0.5 degrees of eigh, unitary within 8 LSB | 0.24 degrees worst (seed normal) over the committed solver cases, every case within the 8 LSB bound | `make test` (Stokes unit testbench) |
| Default top-level list | every test passes | 35 of 36 at P = 64 and at P = 8 (`monitor_short` fails, listed); every other test of the list passes at both sizes | `make test` |
| Mutants | every mutant killed | 17 killed, 11 survivors and 2 proved equivalent by eqy (M14, M24), all listed with reasons, none waived, on the tree before the monitor rows M31 to M34 were added | `make mutants` |
| Timing at P = 8 | 2,500 ps at the slow corner | regfile +839 ps, stokes +76 ps, demapper +720 ps, monitor +464 ps (`make syn-units`); clock estimator +106 ps (`make syn-module`); frequency search +474 ps and lag part +330 ps from scratch wrappers; the other units were not timed after this session's changes (`syn/README.rst` section 6) | `make syn-units`, `make syn-module` |
| Synthesis at P = 64 | cell count, area and slack | not obtained: `read_slang` elaborated the design, Yosys's `proc` pass had not finished after 47 minutes at 9.1 GB and was stopped | `make synth` |

## Known issues

Each line is a test that fails, a target that is missed, or a weakness
found by a probe or by reasoning, with its reason.

- Acquisition misses the 99% target: 93.0% of 500 RTL bursts (`make
  test-acq`) and 94.3% of 20,000 model bursts (`make model-stats`), up from
  81% and 83%. Two honest attempts have been made (the first integration,
  then the periodogram search, the half-symbol trial, the CMA schedule and
  the detector threshold). By the model's loss budget (microarchitecture
  4.2) the losses are cycle slips at 7 dB (2.9%), the normal (1.7%) and the
  frequency estimate (1.1%), mostly at DGD near half a symbol, where the
  seed-only equalizer still carries DGD crosstalk into the first preamble
  cycles. At half-symbol DGD with an even split the model acquires 58.8%
  (`make model-dgd`).
- Penalty misses the 0.6 dB target: 0.82 dB (`make test-penalty`). The
  model's budget is 0.78 dB, and 0.34 dB of it is not attributed (CMA
  residual and interpolator are suspected).
- `monitor_short` fails: SNR and EVM are 1.5 to 3 dB below the stated
  bound at Es/N0 above about 13 dB, because the receiver's own floor
  dominates there. DGD, PDL and frequency are within their bounds on most
  bursts. `make test-monitor` (200 bursts) was not run on the final tree.
- A mid-burst re-seed keeps the half-symbol shift, but the new seed is the
  matched Stokes seed centred on each path's tap energy, the fallback of the
  architecture. Rotating the last healthy tap set was tried and not kept,
  because the stored set is already degraded when a singularity is seen.
- The carrier takes quadrant and noise over window cycles 28 and 29 only,
  because the NCO is valid from cycle 28 and later results would miss the
  first payload beat. The noise estimate averages half as many symbols as
  before.
- A degenerate payload Stokes window is kept out of re-seeding but has no
  report field or flag.
- The half-symbol trial at P = 8 scores about seven lanes per polarization
  and snapshot cycle, so it is much noisier than at P = 64.
- Mutant survivors M03, M04, M09, M13, M18, M20, M22, M23, M25, M27 and M29
  have no killing test yet, and M18, M25 and M27 are not proved equivalent
  (the induction runs did not finish). M14 and M24 are proved equivalent at
  P = 8 only. The monitor's new rows M31 to M34 were first run by CI.
- Timing at P = 8: osd_frontend, osd_burst_seq, osd_timing (main path with
  the trial hold), osd_mimo, osd_tap_update and osd_carrier were not timed
  after this session's changes, the equalizer's shift select and the DGD
  CORDIC in particular. Whole-unit synthesis of osd_carrier and osd_freq
  exceeds 6 GB. The three-multiplier complex product saves about 18% of the
  product stage on a slice and is not adopted yet. No layout was routed.
- `make synth` at P = 64 did not finish (Yosys's `proc` pass, 47 minutes,
  9.1 GB).
- `make elab` runs Yosys on the layout build only. The product build is
  elaborated by both linters.
- Not built: DP-16QAM (grants with format 1 are INVALID), radius-directed
  LMS, blind phase search, formal proofs and coverage targets.
