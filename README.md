# Dominica-AUD

Dominica-AUD is an active-user detector for grant-free massive-MIMO random
access. From the sample covariance Σ_y of one random-access occasion it
estimates the activity γ̂ of up to 2,048 users with non-orthogonal QPSK
signatures of 32 to 128 chips, by maximum-likelihood coordinate descent with
rank-1 updates of Σ⁻¹. It is a SystemVerilog IP block for a base-station
baseband chip: 128 complex MAC lanes, one 360 MHz clock, APB4 registers, a
128-bit AXI4 master and one level interrupt.

```
            APB4                         AXI4 master (128 bit)
              |                                   |
        +-----v------+   descriptors   +----------v-----------+
 irq <--+ dmn_regs   |<--------------->|     dmn_axi_dma      |
        | dmn_job_ctrl|  completions   +--+--------+-------+---+
        +-----+------+                    |        |       |
              | job control     signatures|   Σ_y  |       | list, records
        +-----v-----------------+   +-----v----+ +-v-------+--+ +-----------------+
        |      dmn_engine       |<--+ sig_store| | cov_loader | | result_writer   |
        | sequencer, Σ⁻¹ and Σ_y|   +----------+ +-----+------+ | γ̂ store, list   |
        | triangles, MAC array, |<---------------------+        +--------^--------+
        | adder tree, scalar    |---------------- γ̂, records -----------+
        +-----------------------+
```

## Features

- Folded triangular storage of Σ⁻¹ (37+37 bits) and Σ_y (15+15 bits): each
  triangle takes 50% of the full-matrix bits.
- Fused pass: the rank-1 write-back of one user and the b product of the
  next share one read of every Σ⁻¹ wordline.
- Σ⁻¹ starts at I/σ² from per-wordline written flags, with no write pass.
- User order p = (2i − 1)·j mod K, sweep limit and early exit on the largest
  |d| of a sweep.
- Descriptor ring and completion queue with wrap bits, abort that names its
  job, per-job shadow parameters, sticky error and flag status.
- Resident signature set, reloaded only when the job's set differs.
- Bit-accurate NumPy model of the whole job, and a double-precision model.

## Documents

- doc/interface.rst: ports, registers, rings, memory formats, errors, abort,
  ordering and reset.
- doc/datapath.rst: the algorithm and its exact fixed-point arithmetic.
- doc/wordlength.rst: the word-length study.
- doc/design_review.rst: faults found in the plan, their fixes and the tests
  that cover them.
- tools/README.rst: which tool runs each step, and their versions.

## Build and test

The test command is `make lint test elab mutants`, which CI runs through
`.ci/run`. The tools each step uses, and their versions, are listed in
tools/README.rst; the make include `tools/flow.mk` holds their commands.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the small build |
| `make test` | unit testbenches, the top-level tests on the simulator of record, and a subset under Verilator |
| `make elab` | the whole design of each build read by synthesis: no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate one-line test bugs, each applied to a copy of the RTL and run against its test |
| `make synth` | full-size synthesis at the ASAP7 slow corner, 360 MHz |
| `make fullsize` | two full-size default jobs, bit-exact, with the whole-job cycle count |
| `make roc` | 100 default trials, equal-error probability of the bit-accurate and the double model |
| `make wordlength` | the word-length study |
| `make model-check` | the double model's Σ⁻¹ against a direct inverse after every update |

The small build (`+define+DMN_SMALL`: 16 lanes, 256 users) is used for the
fast bit-exact tests. The RTL is formatted with Verible's formatter and the
flags in `rtl/verible_format.flags`.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| cycles per steady-state update, L = 100 (full build, K = 256, one sweep) | at most 2L + 25 = 225 | 183 (median and maximum over 256 updates, minimum 160) | `make test` (perf_update_l100) |
| Σ⁻¹ accesses per update, L = 128 (full build, two sweeps) | each wordline read once; written once when the rank-1 term is non-zero, never otherwise | 64 reads in every one of 512 updates; writes in exactly the 415 updates whose rank-1 term the model says is non-zero; never two | `make test` (perf_access_l128) |
| Σ⁻¹ storage at L = 128 | at most 55% of the full matrix | 606,208 bits, 50% | memory parameters |
| equal-error probability, 100 default trials | at most 1.10 × the double model | 1.015 (0.01795 against 0.01769) at the stated input level of 16 LSB RMS; 1.085 at 32 LSB (`roc.py --agc-rms 32`) | `make roc` |
| full-size default job, six sweeps, covariance variant | (2.85 M cycles applies to the sample variant) | 2,054,142 and 2,052,809 cycles from descriptor fetch to completion | `make fullsize` |
| synthesis, full size, slow corner | 360 MHz | worst slack +730 ps with ideal clocks, period 1,501 ps by the layout estimate; 2.94 M cells, 487,248 µm² with 172 macros | `make synth` |
| bit-exact against the model | K = 64, L = 16 and two full-size jobs | equal at K = 64, 128 and 256 with L = 16 and 12 on the small build, and on both full-size jobs | `make test`, `make fullsize` |
| idle: no flop outside the register file toggles over 10,000 cycles | | not measured (power controller not built) | |

The access figure reads the requirement the way the design review settled
it: a read served from a wordline's written flag counts as its read, and a
wordline is not written in an update whose rank-1 term is zero, which saves
that share of the Σ⁻¹ write energy.

## Known issues

Each item is listed with its reason. None of them fails CI.

- The sample variant is not built: `dmn_top_sample`, its file list, the
  covariance builder and the stream front end. Its rules, including the
  frames owed, the gating of tready and the stream flush after reset, are in
  the interface specification, and its tests are in the test plan.
- The power controller and the clock-gate wrappers are not built. The
  `test_mode` input has no effect yet, and the idle target (no flop outside
  the register file toggles over 10,000 cycles) is not measured.
- Some full-build jobs at K = 256 and L = 100 drift away from the double
  model in sweep 2, when users overestimated in sweep 1 are removed with
  1 + d·c near 10⁻³: 4 of 9 such jobs in the word-length study, with 22 to
  85 wrong decisions each. The design and the bit-accurate model agree on
  them; the cause is rounding, not range, and no width was changed for it
  yet.
- The formats hold for the stated input level (16 LSB RMS a part). At
  64 LSB the equal-error ratio was 1.37 on 10 trials.
- Line and branch coverage and formal proofs are not run yet, and `make pnr`
  and the equivalence check of a routed netlist have not been run.
- Two mutants are waived, each with its reason in the table: M04 changes a
  reset value that is never read, and M08 loads a register in cycles where
  it is never read. Neither was proved equivalent by eqy or mcy.
- An abort accepted up to about four cycles before the completion's AWVALID
  has no effect, because the completion write is issued inside the block
  before it reaches the bus. The specification defines the window at the
  internal issue.
- One read client keeps at most two 16-beat bursts in flight, so a single
  client's bandwidth falls with memory latency; the three clients together
  keep up to eight.
- The balanced synthesis goal misses 360 MHz on the datapath adders, so
  `make synth` builds for speed, for about 17% more cell area.
