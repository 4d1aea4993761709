Test plan
=========

The covariance top is tested end to end by one module-based testbench
(``dv/tb/tb_top.sv``) against the bit-accurate model. For each job the model
writes the memory image and the expected completion entry, active list and
convergence records, and the testbench compares what the design wrote into
the AXI memory model with them. Expected values come only from the model.
The AXI memory model stalls every channel at random, returns read data of
different IDs interleaved and reordered, injects error responses by address
range or by burst count, and drops its state when the design is reset. Every
test has a cycle watchdog, and the bound checkers in ``dv/checkers`` assert
the bus protocols, the FIFOs, the job controller's invariants, the
datapath's token order and the scalar element's handshake throughout.

``make test`` runs the unit testbenches and the list ``dv/tests/tests.txt``.
``make fullsize`` runs ``dv/tests/fullsize.txt``.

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
tb_axi_dma             outstanding reads, interleaved IDs, 4 KB splits at every
                       offset, error responses on each channel, drain, flush,
                       backpressure, reset in mid-traffic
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

Planned
-------

These cases belong to parts that are not built yet. Their rules are in the
interface chapter.

* Sample variant: a bit-exact sample job with Σ_y read back before the
  sweeps; a parameter-error job followed by a good job on one stream; an
  abort with the stream stalled, then a clean job; early and missing tlast.
* Sample variant with the power controller: an abort with nothing else
  queued followed by an idle period, then a clean job (the owed frame must
  be dropped and the next frame must reach the next job).
* Sample variant: reset with the source left running in mid-frame, then
  STREAM_ENABLE at a frame boundary and three jobs that must each get their
  own frame.
* Power controller: no flop outside the register file toggles over 10,000
  idle cycles.
