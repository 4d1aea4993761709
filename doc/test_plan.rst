Test plan
=========

Both tops are tested end to end by one module-based testbench
(``dv/tb/tb_top.sv``, with ``DMN_SAMPLE_TOP`` defined for the sample top)
against the bit-accurate model. For each job the model
writes the memory image and the expected completion entry, active list and
convergence records, and the testbench compares what the design wrote into
the AXI memory model with them. Expected values come only from the model.
The AXI memory model stalls every channel at random, returns read data of
different IDs interleaved and reordered, injects error responses by address
range or by burst count, and drops its state when the design is reset. Every
test has a cycle watchdog, and the bound checkers in ``dv/checkers`` assert
the bus protocols, the FIFOs, the job controller's invariants, the
datapath's token order and the scalar element's handshake throughout.

The sample top adds a stream source that runs from frame files, with random
gaps, holds, frames of the wrong length and no reset of its own, so it keeps
running across a reset of the block. Its checker asserts the AXI4-Stream
rules, and before the sweeps of every sample job the testbench compares each
Σ_y wordline written with the model's triangle.

``make test`` runs the unit testbenches and the lists ``dv/tests/tests.txt``
and ``dv/tests/tests_sample.txt``. ``make fullsize`` runs
``dv/tests/fullsize.txt`` and ``make random-long`` runs
``dv/tests/random_long.txt``.

Unit testbenches
----------------

=====================  ========================================================
testbench              checks
=====================  ========================================================
tb_datapath            Σ⁻¹ and Σ_y triangles, MAC array and adder tree against a
                       full-matrix computation: b, c, the Σ_y row sums and the
                       written-back Σ⁻¹ with both diagonals and the mirrored
                       halves, at LANES = 16 (L = 16, 12) and LANES = 128
                       (L = 32, 65, 100, 128)
tb_scalar              q, e, the clamp, d, g and the flags against an
                       independent implementation of the datapath chapter,
                       random and directed corners (q − c < 0, γ̂ to exactly
                       zero, 1 + dc ≤ 0, c ≤ 0, saturation of q, e and g)
tb_datapath (+build)   build and scale passes: Σ_y from random and extreme
                       samples, M = 16 and 256, Σ_y saturation, stalls in the
                       stream, then a detection job on the built Σ_y
tb_axi_dma             outstanding reads, interleaved IDs, 4 KB splits at every
                       offset, error responses on each channel, drain, flush,
                       backpressure, reset in mid-traffic; with RX_BURSTS = 4,
                       a single client keeping four bursts in flight
tb_stream              stream front end and builder: every shift, back-to-back
                       beats at L = 8 and 32, early and missing tlast, frames
                       owed, drop-all while STREAM_ENABLE is clear, a fill
                       started with the stream disabled, reset in mid-frame
=====================  ========================================================

Top-level tests
---------------

=====================  ========================================================
group                  tests
=====================  ========================================================
bit-exact              K = 64, 128, 256 at L = 16 and 12 on the 16-lane build,
                       several seeds, one from a random initial state
corner cases           no active user; more active users than L (list
                       overflow); γ̂ driven to exactly zero; 1 + dc ≤ 0; q
                       saturated; back-to-back jobs with different K, L and
                       signature sets; stale γ̂ after a job with large
                       estimates
rings                  descriptor ring wrap; completion queue full
errors                 AXI error on the descriptor, signature, Σ_y and result
                       transfers, each followed by a clean job; completion
                       write error, halt and re-enable; error in mid-load
                       followed by a job with the old signature tag
abort                  in mid-sweep; in mid-load followed by the old tag; with
                       a stale ring pointer; on each cycle around the
                       completion write
signatures             a set that must and must not reload, by counting
                       signature beats
reset and registers    reset in mid-traffic from a random initial state; an
                       APB access in the first cycle after reset; register
                       reset values, access types, PSTRB and PSLVERR
full build             cycles per steady-state update at L = 100; Σ⁻¹ reads
                       and writes per update at L = 128
=====================  ========================================================

Sample top, early exit, errors, reset and power
-----------------------------------------------

=====================  ========================================================
group                  tests
=====================  ========================================================
sample bit-exact       K = 64 at L = 16 with several seeds and shifts, one from
                       a random initial state; back-to-back jobs with
                       different L, M and shift; samples and Σ_y saturated
frames                 parameter error followed by a good job; abort with the
                       stream stalled, before the fill and with an idle period
                       of 10,000 cycles; early and missing tlast, a job queued
                       while the stream is disabled, then realignment; reset
                       in mid-frame with the source running; a beat and an
                       APB access in the first cycle after reset; no bubble at
                       L = 8 and 32
early exit             stop after sweep 2 and 3 of 6 on both builds; a
                       threshold equal to the sweep's largest |d| and one LSB
                       below; exit and limit in the same sweep; the next job
                       unaffected
abort and errors       an abort in every phase of both tops (in the sample
                       top also before and during the fill and in the scale
                       pass); AXI errors on the descriptor, signature, result
                       and list transfers of the sample top, with the frame
                       owed dropped; a parameter error just outside each end of
                       every field's range on both builds; a completion-write
                       error with a queued job
reset                  a reset in every phase of both tops (in the sample top
                       also in mid-frame with the source running), under
                       traffic, then an access on every port in the first
                       cycle after it
random job streams     fixed-seed streams of random jobs with aborts, bus
                       errors, holds and stalls in ``make test``, in both
                       tops; longer ones in ``make random-long``
power                  no signal outside the register file changes over 10,000
                       idle cycles after reset, a job, a bus error and an
                       abort; every gate opens in the cycle of its unit's
                       first event; register writes in the cycles around a
                       gate closing; operand isolation at L = 32; a job with
                       test_mode high
=====================  ========================================================

Netlists
--------

``make gate`` runs after ``make pnr``, outside CI. The equivalence checker
proves each routed netlist equal to its RTL, with the RAM macros as black
boxes on both sides; an undecided proof counts as a failure. The synthesized
netlist of each top runs one bit-exact test (``bitexact_k64_l16_a`` and
``sample_bitexact_d``) on the simulator with the kit's cell models and our
macro models. The testbench then has no internal probes and only the
checkers that it places itself, because the binds name RTL modules, so the
sample top's Σ_y triangle is not compared before the sweeps. The results in
memory and the completion entry are compared as in every bit-exact test. The
bench ``tb_gate_reset`` starts each synthesized and routed netlist with no
initial value anywhere, memories included, and checks that PREADY, PSLVERR,
every AXI VALID and READY, ``smp_tready`` and ``irq`` are known from the
second cycle of reset to 200 cycles after its release.
