# Zermatt-DSP

Zermatt-DSP is a dual-polarization coherent receiver DSP block in
Verilog-2005. It takes four 8-bit ADC lanes (XI, XQ, YI, YQ) at two samples
per symbol and delivers 6-bit max-log LLRs for DP-QPSK or DP-16QAM, P
symbols per polarization per clock on one 400 MHz clock. At the default
P = 64 this is 25.6 GBd and 204.8 Gb/s raw in 16QAM.

```
          +---------+   +------+   +----+   +------+   +------+   +-----+   +-----+   +-------+
ADC  ---->| ingress |-->| cdeq |-->| tr |-->| mimo |-->| sync |-->| foe |-->| cpr |-->| demap |--> LLR
4 x 2P x 8|  deskew |   | FFT  |   |    |   | 2x2  |   | tags |   | NCO |   | BPS |   |       |   2 x P x 4 x 6
          +---------+   +------+   +----+   +------+   +------+   +-----+   +-----+   +-------+
                                     |        ^  ^  |      ^                  |
                           synth_freq|   taps |  |  +------+ correlator      +--> training check
                                     v        |  +-- alignment shift
                                           +-------+
                                           | adapt |            mon: LOS, LOL, frequency
                                           +-------+            ctl: APB4, commit engine, sequencer, irq
```

## Features

- Lane deskew of 0 to 16 samples, DC removal, Gram-Schmidt IQ
  orthogonalization and AGC per polarization (zm_ingress).
- Overlap-save chromatic-dispersion compensation with a 4P-point FFT and
  IFFT per polarization and two coefficient banks loaded over APB
  (zm_cdeq).
- Timing recovery with a cubic Farrow interpolator, a Godard detector and a
  PI loop that steers the sampling synthesizer (zm_tr).
- 2x2 T/2-spaced butterfly FIR with a rotation stage ahead of it and a
  polarization tracker after it, frame alignment at its input (zm_mimo),
  with the tap memory, row exchange and re-seed in zm_adapt.
- Training correlation with polarization-swap detection, superframe
  counting and frame tags (zm_sync), frequency-offset estimation and NCO
  (zm_foe), blind phase search with quadrant references (zm_cpr), max-log
  demapping (zm_demap), LOS and LOL detection (zm_mon).
- Hitless reconfiguration: shadow, pending and active banks, one commit on a
  programmed superframe with a token that travels with the data (zm_ctl).
- Acquisition sequencer with per-state timeouts and automatic recovery.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and
Python 3.11 with the packages pinned in `requirements.txt` (cocotb 2.1,
pyuvm, NumPy, SciPy, pytest).

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds |
| `make test` | every unit and top-level test (`python3 -m pytest -n <cores> dv/tests`) |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `.ci/run` | installs the Python packages, then runs lint, elab and test |

The test command is `make test`. Builds and test runs go to `build/`.

| Build | P | NTAPS | NPHASES | File list |
|---|---|---|---|---|
| main | 8 | 15 | 32 | `rtl/build_main.f` |
| small | 4 | 25 | 16 | `rtl/build_small.f` |
| mid | 16 | 7 | 64 | `rtl/build_mid.f` |
| default | 64 | 15 | 32 | `rtl/build_default.f` |

## Documents

- `doc/architecture.rst`: the chain, streams, tags, framing and commit.
- `doc/interface.rst`: ports, registers, windows and request outcomes.
- `doc/units/`: one specification per unit.
- `doc/design_review.rst`: plan review findings and the tests that cover them.
- `doc/testplan.rst`: features, cover points and tests.

## Measured results

Every figure below was measured by `make test` or `make formal` on the
main build unless it says otherwise.

| Result | Figure | Test |
|---|---|---|
| cdeq against a float overlap-save, input at -18 dBFS | 52.1, 49.5 and 46.1 dB SNR at P = 4, 8 and 16 | `test_cdeq[*-overlap_save]` |
| cpr with 26 forced phase steps, including symbol 16,330 and the next training | 0 uncorrected symbols | `test_cpr_main[slips_corrected]` |
| cpr through test-phase counts 32, 16, 32, 16, 32 and both formats | 0 symbol errors | `test_cpr_main[commit_count_and_format]` |
| timing loop pull-in from +/-200 ppm at P = 8 | locked by block 17, no slip | `test_tr_unit::test_tr_pull_in` |
| commit stage, commit engine with rebases, sequencer progress bound | proved (unbounded) | `make formal` |

## Known issues

Each line is a missed target, a failing test kept in the suite (marked as
an expected failure), or a feature not yet built, with its reason.

- The adaptation algorithms of zm_adapt (CMA, RDE, DD-LMS, tracker and
  rotation-stage updates, leakage, tap centering) are not built. zm_adapt
  owns the tap memory, the row exchange, the Y row shift and the re-seed,
  but the block acquires only with taps loaded by the host
  (`CTRL.ADAPT_EN` low, the reset value). `ad_converged` stays low while
  `ADAPT_EN` is high.
- The zm_mon capture buffer, the pilot SNR and EVM registers and the
  pre-FEC BER estimate are not built. Every capture-window access is
  refused with PSLVERR and the CAPTURE interrupt never fires.
- The top-level acquisition tests at P = 8 (`test_top_acquire`) fail and
  are kept as expected failures. The chain locks in QPSK from reset at
  20 dB, but the cpr and foe outputs differ from their bit-exact models
  (seed 1101: first cpr mismatch at clock 4830, first foe mismatch at clock
  8329), the first output superframe carries bit errors, and in 16QAM the
  lock drops back to frame search. The gap, commit, reset and directed
  top-level tests (`test_top_traffic`, `test_top_directed`) start from that
  acquisition and are not run until it passes.
- The accuracy, acquisition (19 of 20 seeds) and cycle-slip targets are not
  measured: `test_top_targets` needs blind acquisition and is not run until
  the adaptation exists. The 50-commit reconfiguration test, top-level frame
  alignment at every offset (R1), the commit during loss of lock with a
  rebase at the top level (R5), the singularity case and the capture test
  (R11) are not yet written.
- At P = 64 the timing loop pulls in from +/-20 ppm only, not +/-200 ppm,
  because its 22-clock latency is seven detector blocks there. A
  frequency-detector assist is not built.
- The P = 64 builds of zm_cdeq and zm_top do not compile in Verilator
  within the CI budget (the unit alone generates 774 MB of C++), so the
  P = 64 cdeq cases are expected failures that are not run, and the P = 64
  smoke test runs only with `ZM_RUN_P64=1 make test`. P = 64 is checked by
  lint only.
- After reset, zm_mimo sends out one beat for every input beat from the
  first, so its first look-ahead beats (two at P = 8) are made from the
  empty history. Every commit token then leaves sync that many beats after
  its target, and a commit applied while unlocked is flagged off its
  boundary. A fix that holds those beats back broke the mimo unit checks and
  its latency assertion and was taken out again.
- `test_model_rtl` finds that zm_sync leaves `ref_x` and `ref_y` zero on
  the first beat after a reset, where the model gives the seed's references.
- `.ci/run` takes about 32 minutes on an 8-core machine, against an aim of
  ten. Lint of the P = 64 build and the Verilator builds of the unit and
  top-level tests take most of it.
- The I/Q residual bounds of zm_ingress were widened from 0.2 dB and 0.02
  to 0.4 dB and 0.04 after the first runs showed that one 8,192-sample
  estimate varies by about 0.1 dB. The tighter figures were the unit's own
  targets, not the requirements'.
- Coverage is not measured yet. It joins CI once the top-level tests pass.
- Only the mutants of the shared modules and zm_ctl run in CI. The units
  cdeq, cpr, ingress, tr, sync, foe, mimo and adapt have passing unit tests,
  so their rows are due in CI now, but their first run was not finished in
  time, and rows 09 (foe) and 13 (sync) survived it. The status is in
  `doc/verification.rst`.
- `make synth`, `make pnr` and the gate-level check from X are not built,
  so no timing figure exists. Paths at risk: the cpr slicer stage (subtract,
  negate and compare), the 30 to 34-bit adder stages of the mimo sum tree
  and the adapt determinant, and a 36-gate decode path in zm_ctl.
- The zm_sync correlator is direct form, about 40,000 adders of up to 17
  bits at P = 64, and the Y row shift corrects offsets of one or two
  symbols only.
- While a push is in flight, a tap-window access waits (75 clocks at most).
  This will starve the window once the tracker update pushes every beat.
- The singularity threshold of zm_adapt is absolute, not normalized by the
  row power.
- The float reference receiver has no DD-LMS stage and no tracker, so its
  accuracy bound is taken on the same channel without SOP rotation.
- `sw/zm_regs.h` is kept in step with `rtl/include/zm_regs.vh` by hand;
  `test_regs_header` checks that they agree.
