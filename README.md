# Dominica-AUD

Dominica-AUD is an active-user detector for grant-free massive-MIMO random
access. From the sample covariance Σ_y of one random-access occasion it
estimates the activity γ̂ of up to 2,048 users with non-orthogonal QPSK
signatures of 32 to 128 chips, by maximum-likelihood coordinate descent with
rank-1 updates of Σ⁻¹. It is a SystemVerilog IP block for a base-station
baseband chip: 128 complex MAC lanes, one 360 MHz clock, APB4 registers, a
128-bit AXI4 master and one level interrupt. Two tops ship:
`dmn_top_covariance` fetches a precomputed Σ_y triangle over AXI4, and
`dmn_top_sample` builds Σ_y from an AXI4-Stream of antenna samples.

This is release 1.2. Release 1.1 added a second job context to release
1.0: two jobs can run at once, interleaved on the one datapath, so that the
scalar tail of one job's update runs under the other's passes. Release 1.2
gives each user several signatures, so that the list reports which one an
active user sent (joint activity and data detection), and registers the
sample top's stream port. The ID register reads 0x444D4E12 on both tops,
with the revision in bits 7:0 (major 1, minor 2).

Cell-free combining, the detection of one population of users from the
covariances of up to four access points, is built for release 1.3 in both
tops and passes its tests bit-exact. The small build has been laid out and
its netlists checked on the banked RTL, with one hold miss in the
covariance top, and the release's other closure runs are still to come:
full-size synthesis and the 100-trial detection figures. The ID register still reads release
1.2 until then. The results table below
gives each figure with the make target and code that measured it, and the
known issues list what was not run.

```
            APB4                          AXI4 master (128 bit)
              |                                    |
        +-----v-------+   descriptors   +----------v-----------+
 irq <--+ dmn_regs    |<--------------->|     dmn_axi_dma      |
        | (free clock)|   completions   +--+--------+-------+--+
        +--+----------+                    |        |       |
           |    +------------------+       |signatures      | list, records
           +--->| dmn_power_ctrl   |       |        | Σ_y   |
           |    | one gate a unit  |       |        | (cov.)|
        +--v----+-----+      +-------------v-+  +---v-------+--+  +---------------+
        | dmn_job_ctrl|      | dmn_sig_store |  | Σ_y source   |  | result_writer |
        +--+----------+      +-------+-------+  | cov_loader,  |  | γ̂ store, list |
           | job control             |          | or stream_rx |  +-------^-------+
        +--v-------------------------v---+      | and builder  |          |
        |          dmn_engine            |<-----+ (sample top) |          |
        | two contexts, pass arbiter,    |      +------^-------+          |
        | Σ⁻¹ and Σ_y, MAC array, adder  |             |                  |
        | tree, scalar                   +---- γ̂, records ----------------+
        +--------------------------------+        smp_t* (sample top)
```

## Features

- Two job contexts (CONTEXTS = 2 in both tops; a build with one context is
  the release-1.0 engine). Two jobs on one signature set run at once, and a
  pass arbiter interleaves their passes on the one MAC array, adder tree and
  Σ⁻¹ port, so that one context's drain and scalar tail run under the
  other's passes. Each context has its own sequencer, scalar element, a
  registers and γ̂ store, and an ordinary job of each context has a bank of
  its own (column registers, Σ_y set and a quarter of the Σ⁻¹ memory). Descriptors are taken in ring order with a wait for the other
  context before a signature-set change, completions are written in the
  order jobs end, an abort names its job by ring pointer, and a bus error
  fails only its own context's job. The sample stream keeps a queue of
  frame owners in job order.
- Several signatures per user (S = 1, 2, 4 or 8, from descriptor byte
  0x27). The sweeps run over all K signatures as before, and the list scan
  groups them: user u owns signatures u·S to u·S + S − 1, and its entry
  gives the data value (which of them has the largest γ̂), how many are
  above the decision threshold and the second largest γ̂, still one γ̂ a
  cycle, so no cycle is added. At S = 1 every output equals release 1.1's.
  The two contexts may run jobs of different S on one signature set.
- Cell-free combining of up to four access points in one job. A job names
  B access points in its descriptor's AP word, and an AP table gives each
  one's antennas, noise level, weight and Σ_y (or sample shift). Each access
  point's state is a bank (NBANKS = 4 in both tops): its Σ⁻¹ and Σ_y
  triangles, written flags, β column, column registers and pending update.
  Context 0 takes banks from 0 upward and context 1 from NBANKS − 1
  downward, and a job whose banks are held waits in its context. Each
  user's update runs over the banks of its cluster (the access points with
  β > 0) and combines them in the scalar element. An ordinary job is one
  bank with weight and β of 1.0 and gives release 1.2's outputs.
  In the sample top a job takes one frame per access point, in AP order,
  each built into its bank while the next arrives.
- Folded triangular storage of Σ⁻¹ (37+37 bits) and Σ_y (15+15 bits): each
  triangle takes 50% of the full-matrix bits.
- Fused pass: the rank-1 write-back of one user and the b product of the
  next share one read of every Σ⁻¹ wordline.
- Σ⁻¹ starts at I/σ² from per-wordline written flags, with no write pass.
- User order p = (2i − 1)·j mod K, sweep limit and early exit on the largest
  |d| of a sweep.
- Sample variant: one complex sample a clock with no bubble at every L, the
  programmable shift with rounding and saturation, frames owed after failed
  jobs, and Σ_y accumulated in the Σ⁻¹ memory through the lanes' build and
  scale passes while the next antenna arrives. The stream port is
  registered: smp_tready comes from a flop, and every beat lands in a
  two-beat port register before the front end sees it, one cycle later
  than in release 1.1. With two contexts, a source that stays silent for
  16 cycles in a frame lets the other job sweep, so no source behaviour
  can stop both jobs.
- Power controller: a clock gate for each unit outside the register file,
  opened in the cycle of the first event aimed at the unit, quiet SRAM mode
  between jobs, and operand isolation of the lanes beyond L. The engine's
  gate closes on a registered in-flight flag of each pipelined unit, with no
  drain count.
- Descriptor ring and completion queue with wrap bits, abort that names its
  job, per-job shadow parameters, sticky error and flag status.
- Resident signature set, reloaded only when the job's set differs.
- Bit-accurate NumPy model of the whole job, and a double-precision model.

## Documents

- doc/interface.rst: ports, registers, rings, memory formats, errors, abort,
  ordering, reset, the sample stream and power.
- doc/datapath.rst: the algorithm and its exact fixed-point arithmetic.
- doc/wordlength.rst: the word-length study, at the default scenario and at
  the corners of the run-time range.
- doc/design_review.rst: faults found in the plan, their fixes and the tests
  that cover them.
- doc/test_plan.rst: what the testbench covers.
- tools/README.rst: which tool runs each step, and their versions.

## Build and test

The test command is
`make -k -j $(nproc) --output-sync=target formal coverage mutants test lint elab`,
which CI runs through `.ci/run`. The slowest steps come first, and every step
takes its jobs from make's job slots, so the whole run keeps to one job a core.
The tools each step uses, and their versions, are listed in tools/README.rst;
the make include `tools/flow.mk` holds their commands.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both tops, full and small build, with two job contexts and with one |
| `make test` | unit testbenches, the top-level tests of both tops on the simulator of record, and a subset under Verilator, side by side on every core |
| `make elab` | each top and build, with two contexts and with one, read by synthesis: no latch, loop, undriven or multiply driven net |
| `make formal` | formal proofs at small sizes of the FIFO, the DMA units, the stream port register and front end, the sequencer, the pass arbiter, the job controller (with the register file at one context, alone at two), the power controller, the covariance builder, the list scan and the context isolation of the datapath, every task side by side |
| `make mutants` | deliberate one-line test bugs, each applied to a copy of the RTL and run against its test |
| `make synth`, `make synth-sample` | full-size synthesis of either top at the ASAP7 slow corner, 360 MHz |
| `make pnr` | synthesis and layout of both tops on the small build at 360 MHz, slow and fast corner; outside CI (`make -j 2 pnr` runs the two side by side) |
| `make gate` | after `make pnr`: the equivalence check of each routed netlist against its RTL through the synthesized netlist (the top's own logic with the large units as black boxes, each of those units alone, then the synthesized netlist against the routed one), a test of each synthesized netlist with two jobs in the two contexts, checked at the ports and registers, and both netlists of each top out of reset from unknown state; outside CI |
| `make fullsize` | two full-size default jobs on each top, bit-exact, with the whole-job cycle count, two default sample jobs queued together from reset, one default sample job at four signatures per user, and one default cell-free sample job of four access points; on the simulator of record with one thread a run, `FULLSIZE_JOBS` (3) side by side, or under Verilator with `FULLSIZE_SIM=verilator` |
| `make random-long` | longer random job streams than `make test` runs |
| `make roc` | 100 default trials, equal-error probability of the bit-accurate and the double model, the joint activity and data figure at four signatures per user, and the three cell-free figures (bit-accurate against double model, the step against the exact minimum, and the strongest access point alone) |
| `make wordlength`, `make wordlength-corners`, `make wordlength-input`, `make wordlength-cellfree` | the word-length study, at the default scenario, at the corners of the run-time range, at four input levels and for the nodes of the cell-free step |
| `make model-check` | the double model's Σ⁻¹ against a direct inverse after every update |
| `make coverage` | line and branch coverage of both tops under Verilator, on the runs of `dv/tests/coverage.txt`, and the hit count of every cover point |

The small build (`+define+DMN_SMALL`: 16 lanes, 256 users) is used for the
fast bit-exact tests and for the layout, which has over 500,000 cells even at
this size (`make pnr`). It is the full-size design with only that define
changed, laid out from one configuration (`syn/config.mk`, with the top as
`DMN_TOP`) and one set of constraints (`syn/constraints.sdc`) on ASAP7.
With two contexts the small build has both Σ⁻¹ triangles in 19
fakeregfile_64x64 macros (16 of their 64 words), the signatures in one
fakeram7_256x256, and a γ̂ store (one fakeram7_256x256) and a Σ_y triangle
(8 wordlines of 480 bits, two fakeram7_64x256) per context, 26 macros in
all. At full size both Σ⁻¹ triangles sit in 148 fakeregfile_128x64 macros,
where one context takes 148 fakeregfile_64x64. The wrappers build only
arrays of up to 1,024 bits from flops. For the layout, synthesis keeps the
large units as modules, so that the equivalence check can prove each unit
against its RTL and the top with the units as black boxes. The RTL is
formatted with Verible's formatter and the flags in
`rtl/verible_format.flags`.

## Measured results

| target | requirement | measured | make target |
| --- | --- | --- | --- |
| cycles per steady-state update, L = 100 (full build, K = 256, one sweep), a job alone | at most 2L + 25 = 225 | 183 (median and maximum over 256 updates, minimum 160), the same with two contexts built in and with one | `make test` (perf_update_l100, perf_update_l100_one_context) |
| two contexts in steady state, L = 100 (full build, K = 256): cycles for a pair of updates, one of each context | at most 270 | 260 in every one of 501 pairs, timed from the first Σ⁻¹ read of one context's fused pass to that of its next; the interval between one context's γ̂ writes ranges from 237 to 283 (median 260), because the γ̂ write comes at the end of a scalar tail whose length varies | `make test` (ctx_perf_pair_l100) |
| default sample job, K = 2048, L = 100, M = 196, six sweeps | at most 2,850,000 cycles from descriptor fetch to completion | 2,068,645 and 2,066,541, both bit-exact (release 1.1, before the port register, gave 2,068,643 and 2,066,540) | `make fullsize` (fullsize_sample) |
| default sample job at four signatures per user, K = 2048 signatures (512 users, each active with probability 0.4), L = 100, M = 196, six sweeps | bit-exact, at most 2,850,000 cycles | 2,065,267 cycles, bit-exact | `make fullsize` (fullsize_sample_s4) |
| two default sample jobs queued together from reset | at most 3,450,000 cycles from the first descriptor fetch to the second completion, both bit-exact | 3,238,380 cycles, both jobs bit-exact | `make fullsize` (fullsize_sample_two_contexts) |
| Σ⁻¹ accesses per update, L = 128 (full build, two sweeps) | each wordline read once; written once when the rank-1 term is non-zero, never otherwise | a job alone: 64 reads in every one of 512 updates; writes in exactly the 410 updates whose rank-1 term the model says is non-zero; never two. Two jobs at once (K = 256, one set): context 0 read all 64 wordlines once in each of its 512 updates and wrote them in exactly the model's 390; context 1 likewise in its 256 updates, writing in the model's 196; 255 and 256 of those updates ran while the other context swept | `make test` (perf_access_l128, ctx_perf_access_l128) |
| cell-free update cycles, L = 100 (full build, K = 256, one sweep, every user's cluster C access points) | at most 130·C + 95: 225, 355 and 615 at C = 1, 2 and 4 | 183, 313 and 575 (median and maximum over 256 updates; minimum 160, 286 and 542); at C = 1 with ω below 1.0, 186 | `make test` (cellfree_perf_c1, _c2, _c4, _c1_weighted) |
| default cell-free sample job: four access points of 49 antennas, each user's cluster its two strongest, K = 2048, L = 100, six sweeps | at most 4,500,000 cycles from descriptor fetch to completion, bit-exact | 3,667,960 cycles, bit-exact (four frames of 4,900 beats, no bubble) | `make fullsize` (fullsize_sample_cellfree) |
| cell-free Σ⁻¹ accesses, L = 128 (full build, K = 256, two sweeps, clusters of one to three of four access points) | per bank of the cluster, each wordline read once an update and written only when that bank's rank-1 term is non-zero; banks outside the cluster untouched | banks 0 to 3 passed 246, 246, 258 and 282 times, each the model's count, writing in 240, 239, 244 and 271 of them, each the model's; no access fault and no access to a bank outside the cluster | `make test` (cellfree_perf_access_l128) |
| cell-free bit-exact, K = 64, L = 16 (small build) | γ̂, lists and completions equal the model's for B = 1 to 4, clusters of 1 to 4, users with no access point, two cell-free jobs at once, beside an ordinary job, at S = 4; one access point with ω = β = 1.0 equal to the ordinary job | every `cellfree_` test of the covariance top and every `sample_cellfree_` test of the sample top bit-exact, among them the twins of the ordinary job in both tops | `make test` |
| Σ⁻¹ storage at L = 128 | at most 55% of the full matrix, for each context | 606,208 bits a bank, 50%; the four banks in one set of 296 fakeregfile_128x64 at full size (release 1.2, with one bank a context: 148) | none: worked out from the RAM wrappers' parameters |
| idle: no flop outside the register file toggles over 10,000 cycles | none | no value change of any signal outside the register file (about 14,700 signals on the small build, 101,082 on the full build) after reset, after a completed job, after a bus-error job and after an aborted job, in both tops, and after two jobs that ran at once | `make test` (idle_after_*) |
| equal-error probability, 100 default trials | at most 1.10 × the double model | 1.013 (0.01791 against 0.01769) | `make roc` |
| joint activity and data detection, S = 4: K = 2048 signatures, 512 users each active with probability 0.4 (20,302 active over the 100 trials), each sending the signature its two data bits pick; 100 fixed-seed trials pooled | joint equal-error probability at most 1.10 × the double model's, the double model making at least 100 errors | 0.999 (0.02810 against 0.02813); bit-accurate model 551 missed, 27 wrong data, 851 false alarms; double model 552, 27, 852 | `make roc` |
| list scan at S > 1 | no cycle added to a job against S = 1 on the same γ̂ | equal whole-job cycles at S = 8 and S = 1 on the same descriptor and memory, in both tops, with lists of equal length; the scan alone takes the same cycles at every S in the unit bench | `make test` (sigs_same_cycles, sample_sigs_same_cycles, unit run result_writer) |
| equal-error probability at input levels of 8, 16, 32 and 64 LSB RMS a part (50 default trials each) | at most 1.10 × the double model | 1.021, 1.021, 0.982 and 0.993 (double model 0.01863); at 64 LSB the samples clip in 46 of 50 jobs | `make wordlength-input` |
| equal-error probability at the corners (K = 256 and 2048, L = 32, 100 and 128, 50 trials each) | at most 1.10 × the double model | 0.998, 1.021 and 1.018 at K = 2048; at K = 256 neither model makes an error | `make wordlength-corners` |
| bit-exact against the model | K = 64, L = 16 and two full-size jobs | equal on every bit-exact test of both tops on the small build, at K = 256 and L = 100 on the full build, and on the two full-size jobs of each top (covariance top: 2,054,300 and 2,052,578 cycles, where release 1.0 took 2,052,576 for the second); with two contexts, each of two interleaved jobs equal to the model's run of that job alone at K = 64, L = 16 and at L = 100 and 128 on the full build, in both tops | `make test` (ctx_pair_*, sample_ctx_second_frame_*), `make fullsize` |
| two contexts, sample top: a source that holds a frame or pauses in it (full build K = 256 unless noted) | no source behaviour stops both jobs; one beat a clock inside a frame while the source has no gap of 16 cycles or more | the first job completes while the source holds the second frame, before its first beat (L = 16, small build) and mid-frame (L = 16 small build, L = 32); after the source resumes a beat waits at most 2 cycles, one of them the port register's; in random 75% gaps a beat waits at most 7 cycles at L = 16 (small build, bound W = 8) and 30 cycles at L = 32 (bound 32, 37 beats refused); the second frame held until the first job sweeps waits 2 cycles at its first beat and none inside at L = 32 and 64, and none at all at L = 16, 100 and 128; all jobs bit-exact, release RTL | `make test` (sample_ctx_hold_*, sample_ctx_random_gap_*, sample_ctx_second_frame_*) |
| engine clock during the fill, sample top, L = 128 (full build, K = 256, M = 32, 20% stream gaps) | as little power as the algorithm allows (no figure) | runs in 48.5% (2,535) of the 5,228 fill cycles (release RTL), and the gate closes 14 cycles after a pass's last token; with the former 32-cycle drain count the same test gave 60.4% (3,156) and 33 cycles | `make test` (sample_gate_fill_l128) |
| operand isolation, L = 32 (full build) | lanes beyond L hold their operands | no operand register of the 96 absent lanes changes over a whole job | `make test` (isolation_l32) |
| synthesis, full size, slow corner, covariance top, two contexts, several signatures per user | 360 MHz | worst slack +365 ps with ideal clocks (the synthesis tool times with ideal clocks only; the six clock gates, all the kit's ICGx1 cell, are in the netlist), on the path from apb_psel to apb_pslverr; period 1,791 ps by its layout estimate with a clock tree, set by the path from the captured APB address to PRDATA; 3,418,608 cells, 375,033 registers, 591,182 µm², peak memory 10.4 GB. Measured before the ID register was set to 1.2, the only RTL change since. Release 1.1 gave +365 ps, 1,817 ps, 3,425,608 cells, 372,730 registers and 591,819 µm² | `make synth` |
| synthesis, full size, slow corner, sample top, two contexts, several signatures per user, registered stream port | 360 MHz | worst slack +414 ps with ideal clocks, on the path from apb_psel to apb_pslverr; period 1,922 ps by the layout estimate, set by the stream front end's path from its owner queue to the tail drop count; 3,399,809 cells, 372,434 registers, 589,656 µm², peak memory 10.0 GB. Measured before the ID register was set to 1.2, as above. Release 1.1, with the stream port unregistered, gave +53 ps on the path from the smp_tlast input to the tail drop count and 2,037 ps set by smp_tready, 3,357,374 cells, 370,061 registers and 589,162 µm² | `make synth-sample` |
| deliberate one-line test bugs (mutants), 147 rows | every scored row killed by its test, proved equivalent by eqy or mcy, or one of at most two waived | whole CI run of commit 964495e: 118 scored, 109 killed, 9 surviving as proved equivalent or waived in the table (2 waivers), 26 rows whose line is gone and 3 whose copy does not build, in 3,794 s. Earlier figures: 99 scored: 90 killed, 8 proved equivalent by eqy (M47, M58, M60, M86, M87, M89, M91, M105), 1 waived (M08); 20 rows whose line is gone with later changes and 3 whose copy does not build are not scored (M57, the table's second waiver, is among the lines gone). The draws for several signatures per user (M109 to M116) and the registered stream port (M117 to M122) are all killed. The whole table ran in 1,067 s, four rows at a time, in a whole CI run (`.ci/run` on a clean clone) of commit 69d3bce. The draw on the cell-free lines (M123 to M146, 13 of them in control logic) and M20, moved with the combining, were run by row on the cell-free RTL: all 25 killed, M129 and M133 only after the two checker rules of the test plan were added. With the banks 27 rows have lost their lines (M01, M15, M80 and M85 among them) and are not scored. M147, the one eligible line of the draw on the lines changed for a disabled stream and the halt clear, is killed by `halt_clear_sweep` through the halt checker, run by row with M60, which eqy again proved equivalent | `make mutants` |
| formal proofs at small sizes | every task proved | 82 tasks, all passed in 3,129 s in a whole CI run (`.ci/run` on a clean clone) of commit 964495e beside a layout run, with the job controller's `halt` task and the stream front end's `disabled_fill_ends` added (af71d45: 81 tasks in 3,403 s; release 1.2: 79 tasks in 1,170 s). The cell-free changes left several tasks bounded, listed in the known issues; the rest of this cell describes release 1.2's set. Unbounded: the FIFO, burst queue, arbiter, DMA request cut, DMA bus rules (at one context and at two), the DMA engines' delivery to their clients and to the W channel (one context) and their charge of each response to its context (two), stream front end (the owed count at one context, the owner queue at two), sequencer with its grants, pass arbiter (no overlapping passes, a granted pass inside the source window, turns), job controller with the register file at one context (order, queue, abort, and exactly one completion or halt for every fetched descriptor within 16N + 2 cycles when every wait of its surroundings ends within N, at N = 2, 4 and 6) and at two (fetch rules, aborts, completion or halt within 49N + 34 cycles at N = 2, 6 and 10, the set-change ring at N = 2), power controller, covariance builder, the datapath's context isolation (writes and reads), the stream port register (no beat lost, duplicated or reordered, smp_tready low in reset) and the list scan at K = 16 (control, order, counts and flush at S = 1 to 8, and each entry at S = 1 and 2). The list scan's entries at S = 4 and 8 are proved by k-induction of depth 24 only for surroundings that pop the list FIFO at least every other cycle while it holds entries, and with free pops every S is checked to 30 cycles from reset. Bounded: the read engine's last flag to 14 cycles, the DMA engines' delivery at two contexts to 13 cycles (read) and 11 (write), three covariance-builder properties to 18 cycles and the builder with the pass arbiter to 24 cycles. Twelve cover tasks | `make formal` |
| line and branch coverage of the RTL (rtl/ without the macro models), small build under Verilator, and the cover points of the bound checkers | at least 90% of lines and 90% of branches in each top; every cover point hit | covariance top: 94.8% of lines (3,109 of 3,281) and 92.0% of branches (1,337 of 1,454); sample top: 98.6% (3,367 of 3,415) and 96.8% (1,453 of 1,501); all 121 cover points of the covariance top and all 153 of the sample top hit; whole CI run of commit 964495e. The per-file table below is from the run of commit af71d45, before the plan's cell-free sample run | `make coverage` |
| layout, covariance top, small build, two contexts | every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corner, 360 MHz | missed at BC hold by 6.1 ps, the best of two attempts: 841,583 of 841,583 nets routed, no DRC violation; WC setup +115.3 ps, hold +8.8 ps; BC setup +441.3 ps, hold −6.1 ps (a token payload path inside the engine's gated clock tree); 773,862 standard cells and 34 macros, 141,743 µm² of cells, 42.3% of a 337,835 µm² die; RTL of commit ebe1d2a, configuration before the hold margin. The second attempt, with the 20 ps hold margin of commit 3595a18, did not finish (known issues) | `make pnr` |
| layout, sample top, small build, two contexts | as above | met: 832,978 of 832,978 nets routed, no DRC violation; WC setup +80.6 ps, hold +50.4 ps; BC setup +434.3 ps, hold +6.5 ps; 764,225 standard cells and 34 macros, 139,664 µm² of cells, 42.4% of a 331,861 µm² die; RTL of commit ebe1d2a with the configuration of commit 3595a18. The run's final report was made again after the disk had filled while it wrote the parasitics. The attempt before the hold margin also met every target (BC hold +5.6 ps) | `make pnr` |
| synthesized netlists, one bit-exact test each | pass | sample top: `sample_ctx_port_pair_sigs_l16` passes (two jobs of one set at S = 8 and 2 sweeping together, completions, lists and records equal to the model's), RTL of commit ebe1d2a; covariance top as the row above | `make gate` |
| netlists out of reset from unknown state | PREADY, PSLVERR, every AXI VALID and READY, smp_tready and irq known | sample top: known in all 1,863 checks of the synthesized and of the routed netlist, RTL of commit ebe1d2a; covariance top as the row above | `make gate` |
| routed netlists equal to the RTL | proved | sample top: proved unit by unit (the top's own logic with the kept units as black boxes, each of its 49 kept units against its RTL, the scalar element and the row broadcast unit with hints from a second build of each in place, and the routed netlist against the synthesized one), the longest job the scalar element's in 802 s; layout of the table above, RTL of commit ebe1d2a. Covariance top: `make gate-dmn_top_covariance` exited 0 on its first layout (known issues) | `make gate` |

The access figure reads the requirement the way the design review settled
it: a read served from a wordline's written flag counts as its read, and a
wordline is not written in an update whose rank-1 term is zero, which saves
that share of the Σ⁻¹ write energy.

Coverage by file, from `make coverage` in a whole CI run of commit af71d45
(cell-free RTL). Both tops stay above 90% of lines and branches, but nine
units are below 90% in lines or branches in one top or both, because the
coverage plan has no cell-free runs yet: the β loader and store, the job
fetch's AP table checks, the job sequencer's bank waits, the sequencer's
cluster states, the power controller's bank enables and the combining's
cluster paths are taken only by the `cellfree_` tests, which `make test`
runs on the simulator of record. In dmn_sum_tree the `else` of
`stage == 1` is taken only by the second compression stage of the
128-lane build, which is not measured, and the false side of `count > 1`
is taken in neither build, because no group holds a single vector. The
row broadcast's two missed branches (16 of 18) were not looked into. The exclusions and the rules of the count are in the test
plan. The wrap arm of `next_ptr` in `dmn_fifo` is counted as missed
although the FIFOs wrap, because Verilator emits no counter increment for
an arm of a function that ends in `return`.

| file | covariance top, lines | covariance top, branches | sample top, lines | sample top, branches |
| --- | --- | --- | --- | --- |
| dmn_add_select.sv | 2/2 (100.0%) | 4/4 (100.0%) | 2/2 (100.0%) | 4/4 (100.0%) |
| dmn_adder_tree.sv | 70/70 (100.0%) | 28/28 (100.0%) | 70/70 (100.0%) | 28/28 (100.0%) |
| dmn_axi_dma.sv | 12/12 (100.0%) | 4/4 (100.0%) | 12/12 (100.0%) | 4/4 (100.0%) |
| dmn_axi_dma_rd.sv | 70/70 (100.0%) | 34/35 (97.1%) | 70/70 (100.0%) | 34/35 (97.1%) |
| dmn_axi_dma_wr.sv | 93/93 (100.0%) | 52/53 (98.1%) | 93/93 (100.0%) | 52/53 (98.1%) |
| dmn_beta_loader.sv | 74/100 (74.0%) | 27/44 (61.4%) | 70/100 (70.0%) | 25/44 (56.8%) |
| dmn_beta_store.sv | 9/9 (100.0%) | 5/6 (83.3%) | 9/9 (100.0%) | 5/6 (83.3%) |
| dmn_clock_gate.sv | 3/3 (100.0%) | 2/2 (100.0%) | 3/3 (100.0%) | 2/2 (100.0%) |
| dmn_core.sv | 12/12 (100.0%) | 4/4 (100.0%) | 12/12 (100.0%) | 4/4 (100.0%) |
| dmn_cov_builder.sv | not in this top |    | 146/146 (100.0%) | 57/57 (100.0%) |
| dmn_cov_loader.sv | 195/204 (95.6%) | 78/83 (94.0%) | not in this top |    |
| dmn_divider.sv | 39/39 (100.0%) | 13/13 (100.0%) | 39/39 (100.0%) | 13/13 (100.0%) |
| dmn_dma_burst_queue.sv | 45/45 (100.0%) | 21/21 (100.0%) | 45/45 (100.0%) | 21/21 (100.0%) |
| dmn_dma_ctx_track.sv | 18/18 (100.0%) | 15/15 (100.0%) | 18/18 (100.0%) | 15/15 (100.0%) |
| dmn_dma_request.sv | 30/30 (100.0%) | 16/16 (100.0%) | 30/30 (100.0%) | 16/16 (100.0%) |
| dmn_engine.sv | 86/86 (100.0%) | 31/32 (96.9%) | 86/86 (100.0%) | 30/32 (93.8%) |
| dmn_fifo.sv | 18/19 (94.7%) | 13/14 (92.9%) | 18/19 (94.7%) | 13/14 (92.9%) |
| dmn_job_cpl.sv | 63/63 (100.0%) | 32/32 (100.0%) | 63/63 (100.0%) | 32/32 (100.0%) |
| dmn_job_ctrl.sv | 56/57 (98.2%) | 27/28 (96.4%) | 56/57 (98.2%) | 27/28 (96.4%) |
| dmn_job_fetch.sv | 119/146 (81.5%) | 41/54 (75.9%) | 110/146 (75.3%) | 36/54 (66.7%) |
| dmn_job_seq.sv | 227/253 (89.7%) | 124/146 (84.9%) | 230/253 (90.9%) | 126/146 (86.3%) |
| dmn_lane_role.sv | 17/17 (100.0%) | 5/5 (100.0%) | 17/17 (100.0%) | 5/5 (100.0%) |
| dmn_list_scan.sv | 70/70 (100.0%) | 31/31 (100.0%) | 70/70 (100.0%) | 31/31 (100.0%) |
| dmn_mac_array.sv | 40/40 (100.0%) | 13/14 (92.9%) | 40/40 (100.0%) | 13/14 (92.9%) |
| dmn_mac_column.sv | 57/57 (100.0%) | 28/30 (93.3%) | 57/57 (100.0%) | 28/30 (93.3%) |
| dmn_mac_lane.sv | 215/215 (100.0%) | 93/94 (98.9%) | 215/215 (100.0%) | 93/94 (98.9%) |
| dmn_mult_pipe.sv | 48/48 (100.0%) | 17/18 (94.4%) | 48/48 (100.0%) | 17/18 (94.4%) |
| dmn_multiplier.sv | 56/56 (100.0%) | 9/9 (100.0%) | 56/56 (100.0%) | 9/9 (100.0%) |
| dmn_pass_arbiter.sv | 26/26 (100.0%) | 10/10 (100.0%) | 26/26 (100.0%) | 10/10 (100.0%) |
| dmn_pkg.sv | no procedural code |    | no procedural code |    |
| dmn_power_ctrl.sv | 20/20 (100.0%) | 8/8 (100.0%) | 19/20 (95.0%) | 7/8 (87.5%) |
| dmn_ram_1r1w.sv | 1/1 (100.0%) | 0/0 (-%) | 1/1 (100.0%) | 0/0 (-%) |
| dmn_ram_1rw.sv | 1/1 (100.0%) | 0/0 (-%) | 1/1 (100.0%) | 0/0 (-%) |
| dmn_regs.sv | 236/240 (98.3%) | 110/113 (97.3%) | 239/240 (99.6%) | 112/113 (99.1%) |
| dmn_reset_sync.sv | 5/5 (100.0%) | 2/2 (100.0%) | 5/5 (100.0%) | 2/2 (100.0%) |
| dmn_result_writer.sv | 140/147 (95.2%) | 68/74 (91.9%) | 146/147 (99.3%) | 71/74 (95.9%) |
| dmn_row_bcast.sv | 35/35 (100.0%) | 16/18 (88.9%) | 35/35 (100.0%) | 16/18 (88.9%) |
| dmn_rr_arbiter.sv | 29/29 (100.0%) | 13/13 (100.0%) | 29/29 (100.0%) | 13/13 (100.0%) |
| dmn_scalar.sv | 127/128 (99.2%) | 49/51 (96.1%) | 127/128 (99.2%) | 49/51 (96.1%) |
| dmn_scalar_combine.sv | 257/277 (92.8%) | 105/118 (89.0%) | 252/277 (91.0%) | 101/118 (85.6%) |
| dmn_sequencer.sv | 276/323 (85.4%) | 86/104 (82.7%) | 256/323 (79.3%) | 75/104 (72.1%) |
| dmn_sig_store.sv | 97/99 (98.0%) | 50/52 (96.2%) | 97/99 (98.0%) | 50/52 (96.2%) |
| dmn_stream_rx.sv | not in this top |    | 155/158 (98.1%) | 51/54 (94.4%) |
| dmn_stream_skid.sv | not in this top |    | 32/32 (100.0%) | 18/18 (100.0%) |
| dmn_sum_tree.sv | 41/41 (100.0%) | 16/18 (88.9%) | 41/41 (100.0%) | 16/18 (88.9%) |
| dmn_token_pipe.sv | 28/28 (100.0%) | 10/10 (100.0%) | 28/28 (100.0%) | 10/10 (100.0%) |
| dmn_top_covariance.sv | no procedural code |    | not in this top |    |
| dmn_top_sample.sv | not in this top |    | no procedural code |    |
| dmn_tri_mem.sv | 46/47 (97.9%) | 27/28 (96.4%) | 46/47 (97.9%) | 27/28 (96.4%) |
| **total** | 3109/3281 (94.8%) | 1337/1454 (92.0%) | 3220/3413 (94.3%) | 1368/1500 (91.2%) |

## Known issues

Each item is listed with its reason. None of them fails CI.

- Cell-free detection quality was measured on 24 of the 100 trials the
  requirement names. `make roc` ran them in 90 minutes on a loaded machine
  (about 11 minutes a trial in one process) and reports the run as missed:
  the double model made 86 errors, fewer than the 100 required, so the
  figures below are not the requirement's. Over those 24 trials the
  bit-accurate model gives 1.015 times the double model's equal-error
  probability (0.00177 against 0.00174, 9 missed and 78 false alarms against
  9 and 77), the plan's step gives 1.000 times the exact minimum's, and each
  user's strongest access point alone gives 7.50 times the combined step's.
  The 100 trials need about six hours in three processes on such a machine.
- The word lengths of the combined step (`make wordlength-cellfree`) were
  scanned on 4 trials only, so a width is judged on 19 double-model errors
  and the smallest widths found are not design values. The weight ω was not
  scanned, because every ω of the default scenario is 1.0.
- Full-size synthesis and the full-size jobs of release 1.2 (`make synth`,
  `make fullsize`) were not rerun after the banks were added, so their
  figures above belong to release 1.2's RTL. The four banks take the Σ⁻¹
  memory from 148 to 296 macros at full size.
- The covariance top's layout misses hold at the fast corner by 6.1 ps
  (`make pnr`, RTL of commit ebe1d2a), on a short path between two token
  payload registers inside the engine's gated clock tree. Every other
  layout target is met in both tops. The 20 ps hold margin of commit
  3595a18 brought the sample top from +5.6 to +6.5 ps, but its covariance
  run did not finish: the disk filled during clock tree synthesis, and the
  run resumed from the placed design was stopped in hold repair for lack of
  time. `make gate-dmn_top_covariance` exited 0 on the first layout, whose
  per-job figures were lost with its build folder, deleted to free the
  disk.
- The halt's agreement with ERROR.HALT (the bit set only while every
  context is halted, a release only after a write that cleared the set bit)
  is proved at one context only (`make formal`, task `halt` of the job
  controller with the register file). The two-context proof of the job
  controller has no register file, so at two contexts the rule is checked
  by the halt checker in simulation only. STATUS.HALTED reads 1 one cycle
  before ERROR.HALT is set, and one cycle after a clear has cleared the bit.
  An APB read cannot act on either cycle, so software sees them agree.
- The halt clear sweeps (`halt_clear_sweep*`) accept either outcome at every
  offset after the response and require at least one release, but do not
  pin the offset at which the clear starts to act. The sample top's sweep
  with a job in the other context (`sample_halt_clear_sweep_other`) halts
  before that job's drain reaches the clear, so a clear during the other
  context's drain is covered by `ctx_early_clear_*` only.
- `sample_early_tlast_queued_one_context` passes on the RTL before the
  running-fill mend too: with one context the second job is fetched after
  the first one's completion, so it starts its fill with STREAM_ENABLE
  already clear. It checks that rule, not the mend. The two-context tests of
  a disabled stream always have the failing job in context 0, and they read
  STATUS.BUSY and the context status some 8 cycles after the entry, not on
  an exact cycle.
- The coverage plan has one cell-free run only
  (`sample_cellfree_clear_between_frames`, for its cover point), so the
  per-file figures of the cell-free units (the β loader, the job fetch's AP table checks, the
  sequencer's cluster states) come only from the ordinary runs.
- Proofs weakened by the cell-free changes, each with its reason in its
  task file: the stream front end's two-context tasks are bounded checks of
  7 cycles from reset (the counted owner entries left their induction
  undecided in 30 minutes); the job controller's bank task is a bounded
  check of 16 cycles, with no cover task; the sequencer's cluster task is
  bounded at 21 cycles, before the first update's result; the datapath's
  context isolation is a bounded check of 16 cycles for ordinary jobs only
  (its induction failed with the cluster-aware sequencer), and its covers
  of the fused-pass registers and Σ_y reads are kept for the two banks
  that ordinary jobs use. The covariance builder is proved again by
  induction, with the assumption that the two contexts hold at most NBANKS
  banks between them, which the job controller ensures. The stream front
  end's checker, which runs on every sample-top test, keeps the full
  properties.
- The testbench's Σ_y write check of a cell-free sample job follows each
  write to its job and AP, but compares values only for AP 0's bank; the
  triangles of the other APs are checked through the job's bit-exact
  results.
- A cluster of one access point with ω below 1.0 and β = 1.0 takes 3
  cycles more after the last q than one with ω = β = 1.0, and one with β
  below 1.0 takes 6 more, whatever its ω. The first 3 are the N multiply
  and the other 3 the dβ multiply. Neither can be hidden, because each
  result is rounded before the next multiply takes it. A multiplier of
  fewer than three stages was not tried, because only a full-size
  synthesis could show that it still meets 360 MHz. For a cluster of one
  the e multiply takes N straight from the N multiplier, without the
  register of the N sum, which saves 1 of the 4 cycles that ω below 1.0
  used to cost. On the scalar bench's clusters of one that move γ̂, the
  shortest latency after the last q is 32 cycles at ω = β = 1.0, 35 with
  ω below 1.0 and 38 with β below 1.0 (32, 36 and 39 without the
  bypass), in the scalar_full unit run of `make test`. A cluster of one
  with ω = β = 1.0, as every ordinary job, keeps release 1.2's latency.
- The b registers, mirror accumulators and row sums are kept per bank,
  about 46,000 flops more at full size than handing them over at the pass
  boundary would need.
- A cell-free job spends a few cycles more than the pass budget on each
  user with an empty cluster and at each sweep start, and a chip reload
  (10 cycles) after skipped users.
- With NBANKS = 4 a B = 3 job never waits behind an ordinary job in the
  other context, because their banks never overlap, so that case of the
  plan is tested as a job that runs beside it (`cellfree_beside_ordinary_b`).
  The wait of a B = 3 job is tested behind a B = 2 job.
- The tests of a bank wait combined with a signature-set wait
  (`cellfree_wait_bank_and_set`, `sample_cellfree_wait_bank_and_set`)
  check the ring order and every result, but do not show that the job
  really waited for both. The sample top has no cell-free reset in mid-job
  (a listed job stream cannot renumber its descriptors after a reset), and
  among the AP field errors its tests plant only a weight of zero; the
  covariance top tests every field.
- dmn_core derives each context's bank mask for the β store and the power
  controller with the same loop over job_bank as the engine's bank
  ownership and the job sequencer's held mask. One derivation, exported by
  the job controller, should serve all three; the change touches the port
  lists of the engine and the job controller, their benches and the
  isolation proof, and was left for that reason.
- In the sample top the random streams plant a halt only on a job that
  runs alone. A halt beside a job that waits for its frame, takes it or
  sweeps is covered by the directed `sample_halt_*` tests only. A Σ_y read
  error exists in the covariance top only.
- The random streams at two contexts compare the completion order only
  between jobs whose end the bus shows exactly (a job that ends well, and
  one that fails its check), with a margin of 16 cycles. The end of a job
  that fails on the bus or is aborted is not compared, and ties are left to
  `ctx_end_order`.
- The random-stream checker charges a signature read error to the job it
  takes as the loader: the oldest job on that set in a context that has
  passed its check and not failed. The rule comes from the interface
  chapter; the block's own charge is not read.
- A whole `.ci/run` on a clean clone of commit 964495e passed in 4,538 s
  (223 covariance and 186 sample tests, 48 unit runs, the Verilator subset,
  coverage, 82 proofs and 118 scored mutants), beside layout and netlist
  runs of both tops, so CI takes well over the half hour on this machine.
- A whole `.ci/run` on a clean clone of release 1.2 passed in 1,312 s on
  one machine of eight cores and in 3,036 s on another, where each step
  took 2.0 to 2.6 times as long with the same work (the test plan gives
  both). The requirements' half hour is met on the first machine only.
  The cell-free work adds about 70 tests, five of them full-build runs of
  8 to 13 minutes, and 24 mutant rows. A whole run of the cell-free RTL
  (commit af71d45) on the second machine, beside one full-size simulation,
  took 3,363 s for coverage and 3,410 s for the proofs, with the tests
  still running after an hour, so CI now takes well over the half hour
  there. The slow steps were not split further.
- Each full-size synthesis needs about 10 GB and half an hour, so it runs
  only on a machine that has that memory free. No equivalence check, layout
  or netlist run was made at full size. The layout of the small build takes
  up to 8 GB in detailed routing, and a compile of the testbench's
  Verilator model beside it can take the rest of a 24 GB machine.
- The port register still uses smp_tvalid and smp_tlast in the next state
  of its own flops (which register takes the beat, and a stop of smp_tready
  after a taken tlast, about two gates deep). No other logic sees the port
  before the register. The stop keeps beats of two frames out of the
  register, so that a frame whose job has no context yet is never taken.
- The port register and the stream front end are proved separately. If a
  source resumes in exactly the cycle in which the front end sees its
  16-cycle silence end, a one-cycle window release still happens; the tests
  keep within the stated bound, but this case is not proved.
- The port register never fills with both beats because the builder has no
  room: smp_tready follows the front end's wish one cycle late, and that
  wish already counts the room of the next cycle. This was reasoned and
  seen in every small-build sample test under Verilator, not proved, so the
  cover point for that case is a single beat held while the room is low
  (`cover_held_room_low`), and both beats are held only after a beat M·L
  without tlast (`cover_two_held`).
- With the stream disabled and no frame owed, the front end's clock gate
  may open without any idle test noticing, because the idle tests count
  value changes, not clock edges (shown by mutant M120, which the source
  gate checker of `sample_abort_idle` kills).
- A job at S = 8 takes the same cycles as at S = 1 only when both write
  lists of the same length, because a full 16-entry burst leaves while the
  scan runs and a shorter one waits for the scan's end. The tests compare
  jobs with equal list lengths.
- A tie between two of a user's signatures at equal power needs a Σ_y that
  no sample stream gives, so the sample top tests a tie only where both γ̂
  saturate (`sample_sigs_tie`); the covariance top tests both kinds.
- `make fullsize FULLSIZE_SIM=verilator`, the Verilator stand-in, was last
  run on release 1.1, where it ended the second job of `fullsize_sample`
  one cycle later than the simulator of record (2,066,541 against
  2,066,540 cycles), both bit-exact. The difference was not looked into,
  and the stand-in was not run on release 1.2. The figures above are the
  simulator of record's.
- A build with one context keeps release 1.0's behaviour, cycle counts and
  memories, shown by the tests, but for the sample top's port register,
  which adds one cycle to the stream, and not its exact area: the q path's b
  select has registers of its own (2 × 64 bits at full size), and a few
  control flops were added. It was not checked for equivalence with the
  release.
- Some properties of the two contexts are bounded, not proved. Three of
  the covariance builder's (scale pass after the M-th build write, fill
  done after the scale pass, no token inside a given window) are checked to
  18 cycles. The builder joined to the pass arbiter (no source token on a
  granted pass, through a window release) is checked to 24 cycles from
  reset only, at L up to 8, two antennas and a release after one silent
  cycle, because abc pdr did not decide it in 5 minutes. The bound of W
  cycles on a beat's wait after a release is argued in the interface
  chapter and measured by the tests, not proved. The DMA engines' delivery
  of each beat to the client and context that asked for it is checked to
  13 cycles (read) and 11 cycles (write) at two contexts. These depths just
  reach a flush that meets bursts of the context in flight, a new request
  of the same context and a beat of it delivered (read) or sent on W
  (write), as the cover tasks show, but no longer sequence such as a second
  flush of the context. abc pdr gave no answer in 18 minutes, and
  k-induction fails without invariants over the receive and transmit
  FIFOs, which were not written. The charging of each response to its
  burst's context and the per-context counts are proved unbounded.
- The job controller's two-context proofs hold for surroundings whose every
  wait ends within N cycles, at N = 2, 6 and 10 (the three-job ring at
  N = 2 only), with a ring of 4, a completion queue of 2, two signature
  sets and fixed K and L, and with a model of the signature store in place
  of dmn_sig_store. The proved bound, 49N + 34 cycles from a descriptor's
  request to its completion or halt, is generous and not shown to be
  reached. A race that needs waits longer than 10 cycles is not excluded
  by the proof; one of the two faults the proofs found needed N of 9 or
  more. With two contexts the per-context bounds of 16N + 2 and 11N + 4
  are checked in simulation only.
- The proof of context isolation (`make formal`) covers the writes and the
  reads of each context's storage but not the values, on the 16-lane build
  with the arithmetic and RAM arrays cut. It watches the low bit of each
  column register, so a read select is checked only through that bit, and it
  assumes that a source token never meets a sequencer token, which the
  builder's window promises. The γ̂ stores have a read port per context and
  no shared select, so their read side rests on the scalar element's own
  inputs and the signature row's user. Its cover task reaches every checked
  write and read of both contexts, the last of them (the γ̂ write and the q
  select) 34 and 35 cycles from reset. The simulation copies in the engine,
  lane and column checkers compare whole words on every test.
- With one context, a job that fails inside its frame holds smp_tready low
  from about its flush until about its completion, as in release 1.0, plus
  the port register's cycle. No test requires a length for that wait, and
  its exact length was not measured again after the port register was
  added. With two contexts, smp_tready is low inside a frame only after
  a window release and in the two cycles after a beat M·L without tlast.
  `sample_ctx_missing_tlast_b` requires exactly those two cycles, and
  `sample_missing_tlast` counts them but requires no number. The line that
  hands a flushed job's frame over as a drop has no row in the mutant table;
  the tests that caught its absence are `sample_ctx_sig_retry`,
  `sample_ctx_sig_retry_frame_end` and `sample_ctx_missing_tlast_b`.
- The stream front end's proof assumes that no job ends while it fills.
  A halt does end a filling job, in the cycle of its flush, and that case
  is left to the `sample_halt_*` simulations and the front end's checker,
  because with it admitted the induction at two contexts ran past half an
  hour.
- A completion-write error halts both contexts. The other job stops with no
  completion entry, and its descriptor counts as consumed, as the interface
  chapter says.
- With two contexts, a source that pauses 16 cycles or more inside a frame
  may find smp_tready low for up to W + 1 cycles when it resumes (65 on the
  full build), each time; the extra cycle is the port register's. At a random gap rate of 50% such a pause comes
  about once in 65,000 cycles.
- The builder reserves its window cautiously (none from a frame's last beat
  until its scale pass), and the arbiter adds the scale pass's four-cycle
  lead before build passes too, which do not need it.
- Netlist runs have no probes, so the memory model charges every error
  response to context 0 there, and a two-context error stream would fail
  on a netlist.

- Quiet SRAM mode holds the macros' enables low. Their address and data
  pins hold because the units that drive them are stopped; there are no
  hold registers. The power controller's proof shows that a RAM is quiet
  only while its driving units are stopped, but that the pins then hold is
  confirmed by a simulation checker only.
- Dropping the builder's term from the Σ_y RAM's quiet condition passes the
  sample tests tried, because the builder's gate never runs alone in them;
  only the power controller's proof (`make formal`) catches it.
- The job controller's completion bound (every fetched descriptor ends
  within 16N + 2 cycles in one completion or a halt, and a descriptor at the
  ring head is requested within 11N + 4 while the engine stays enabled) is
  proved for surroundings whose every wait ends within N cycles, at N = 2, 4
  and 6 with rings and queues of 4 entries, because the proof cannot hold
  the whole datapath. That the real units and DMA finish within such an N
  is shown by the tests; the simulation copy checks the same formulas with N
  taken as the longest wait seen in each job, which is loose for jobs whose
  sweeps take thousands of cycles.
- Ownership of the Σ_y triangle is proved in local pieces (the builder's
  passes lie inside the fill, the engine starts only after both loads end);
  that the engine reads Σ_y by no path other than the sequencer's passes,
  and that no Σ⁻¹ wordline is read while a write to it is pending, are
  checked in simulation only, by the engine checker on every test.
- Build and scale tokens ride the engine's delay line to its last stage,
  although their pass ends at the term stage, so the engine's clock runs
  about three cycles longer than it must after each build pass, some 2% of
  the fill at L = 128.
- The idle toggle count runs on the simulator of record only, because it
  reads a VCD with arrays and the Verilator build has no tracing.
- At the K = 256 corners the double model makes no error in 50 trials, so
  the 1.10 ratio is undefined there; we read the target as no error allowed.
  h keeps little margin: drift still shows at 26 fraction bits, we use 28,
  and 27 was not tried.
- Line and branch coverage is measured on the small build only. No
  full-build test, and no full-build unit run other than the DMA's (whose
  RTL does not depend on the build), was tried under coverage, so an arm
  that only the 128-lane build takes counts as missed.
- One scored mutant is waived, with its reason in the table: M08 loads a
  register in cycles where it is never read. It is not proved by eqy. M57
  (waived) and M04 (proved by eqy) were scored in release 1.0, and their
  lines are gone with the two-context changes. M58
  and M60 are proved with the register file inside a model of its
  surroundings: an APB master that keeps the bus sequence, holds the request
  of the setup phase through the access phase (the write data of a read
  included) and reads PRDATA only as a transfer completes, and halt_clear
  hidden in the first cycle after reset. That a read's captured write data
  is never used, and that the job and power controllers ignore halt_clear in
  that first cycle, is shown by reading. Both rows survive their test
  (registers), as equivalent rows must. M91 is proved the same way, with a
  MAC column's b flag hidden in the first cycle after reset, and that the
  sequencer ignores the flag in IDLE, where it is in that cycle, is shown
  by reading.
- The two-context engine bench (`engine_16_k64` and its variants) checks
  each context's records, sweeps, early exit, active count and updates, but
  not the rejected and saturated flags of its statistics. The top-level
  tests check both flags in every completion entry, and the pair runs of
  the datapath bench check the datapath's saturation flags of each context
  after every update.
- The equivalence proof of the scalar element gets its hints from a second
  synthesis of the unit in place, whose netlist differs from the kept
  module's in about 1% of cells. A planted change of one gate in a row
  multiplier's partial product gave no answer within 998 s, which fails
  `make gate` but does not show that the proof would find such a fault.
  The tools page has the runs.
- The gate-level tests run without the testbench's internal probes and
  bound checkers, and the sample test without the Σ_y check before the
  sweeps. The cell models run without timing, so a gated clock reaches its
  flops a few evaluation steps after `clk`.
- The table scores more than the requirements' 30 mutants, because every
  new unit added its share, top-up rows replace rows whose lines moved, and
  a second draw of 30 rows covers the lines changed for two contexts.
- For a bus error the specification gives no time from the error response
  to the flush, so the testbench's Σ_y check bounds such a job's Σ_y writes
  only by the job's last beat and by its first γ̂ write.
- The read engine's last flag on the last beat of each request is proved
  only to a depth of 14 cycles (`make formal`). That depth just reaches a
  flush that meets bursts on the bus, a new request after it and the last
  beat of that request delivered, as its cover task shows, but no second
  flush. The DMA checker's copy of the property checks it on every test
  that holds the master. The rest of the engines' delivery to their clients
  and to the W channel is proved unbounded. An induction of the last flag,
  with invariants that place every queued and granted burst of the tracked
  request, ran for over nine minutes on a shared machine without an answer
  and was left out. No proof covers liveness, such as every request being
  served in the end.
- The tests `abort_check_cycles` and `sample_abort_check_cycles` take the
  expected tag and JOB registers of each aborted job from the phase that
  STATUS shows in the cycle the abort arrives, read through a probe of the
  block. A wrong phase in the block would shift those expectations rather
  than fail the test.
- There is no cover point for an EXOKAY response. The memory model gives any
  response other than OKAY as a failed transfer (read data zeroed, write
  dropped), so no test can give EXOKAY as a slave would.
- One read client keeps at most two 16-beat bursts in flight (RX_BURSTS = 2),
  so a single client reads 0.27 beats a cycle at 100 cycles of memory
  latency. RX_BURSTS = 4 with a burst queue of three doubles that
  (`make test`), for about 1% more block area by a one-off estimate that no
  make target repeats.
- Synthesis optimizes for speed alone, because with area weighed in the
  datapath adders became ripple chains that miss 360 MHz. That costs about
  17% more cell area, by a one-off comparison that no make target repeats.
