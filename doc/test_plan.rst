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
4 KB pages             Σ_y, list and record transfers that start just below
                       a 4 KB boundary, so the DMA splits their bursts
errors                 AXI error on the descriptor, signature, Σ_y and result
                       transfers, each followed by a clean job, with DECERR
                       on a Σ_y read and a result write; completion
                       write error, halt and re-enable; error in mid-load
                       followed by a job with the old signature tag
abort                  in mid-sweep; in mid-load followed by the old tag; with
                       a stale ring pointer; on each cycle around the
                       completion write and in the 14 cycles before it; on
                       each cycle from the descriptor's arrival into the
                       load; while the completion waits for queue space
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
                       L = 8 and 32; two frames owed while the source is held
early exit             stop after sweep 2 and 3 of 6 on both builds; a
                       threshold equal to the sweep's largest |d| and one LSB
                       below; exit and limit in the same sweep; the next job
                       unaffected
abort and errors       an abort in every phase of both tops (in the sample
                       top also before and during the fill and in the scale
                       pass); AXI errors on the descriptor, signature, result
                       and list transfers of the sample top (DECERR on a
                       signature read and a result write), with the frame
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

Cover points
------------

The bound checkers also hold the plan's cover points, as ``cover property``
statements labelled ``cover_<what>``. Built under Verilator with
``--coverage-user``, each point appears in the coverage data as a user point
with its hit count, and a point counts as hit when the sum over its instances
in one top is non-zero. Every point is placed in the checker of the unit
where the event is visible, and is hit by the top-level tests named below.
Every job opens and closes every clock gate, so the tables name just two of
the many tests that hit the gate points.

The tests named were read from the coverage data of Verilator runs
(``--coverage-user --assert``, otherwise the flags of the Verilator subset in
the Makefile) of the small-build tests of both lists. Only
``sample_random_failures``, a known issue, was not run under Verilator for
these counts. The four ``idle_after_*_sample`` tests ran, but fail there,
because the idle toggle count needs the simulator of record, so they are not
named here. Every test named also passes on the simulator of record.

Points that only the sample top can reach (the stream-error status, the build
and scale passes and saturation in the Σ_y scale) are compiled only with
``DMN_SAMPLE_TOP``, which the test runner defines for that top. The stream
front end's points sit in its own checker, which only the sample top binds.
Verilator merges the points of a generate loop into one, so the clock gates
get one pair of labels each, from one macro line per gate in the power
checker. A gate added to the power controller needs its bit in
``gate_open`` and one more such line.

Job controller (``dmn_job_ctrl_checker``). A status point counts completion
writes with that status, an OK point counts OK completions with that flag,
and an abort point counts aborts taken while STATUS.PHASE shows that phase.

=================================  ================================  ================================================
point                              covariance top                    sample top
=================================  ================================  ================================================
``cover_status_ok``                bitexact_k64_l16_a                sample_bitexact_a
``cover_status_param_error``       param_error_small                 sample_param_error
``cover_status_bus_error``         bus_error_descriptor              sample_bus_error_descriptor
``cover_status_aborted``           abort_mid_sweep                   sample_abort_mid_sweep
``cover_status_stream_error``      (not in this top)                 sample_early_tlast, sample_missing_tlast
``cover_ok_rejected``              corner_rejected                   sample_corner_rejected
``cover_ok_saturated``             corner_q_saturated                sample_shift_saturates
``cover_ok_list_overflow``         corner_list_overflow              sample_corner_list_overflow
``cover_ok_early_exit``            early_exit_sweep2                 sample_corner_rejected, sample_sigma_y_saturates
``cover_abort_fetch``              abort_fetch                       sample_abort_fetch
``cover_abort_check``              abort_check_cycles                sample_abort_check_cycles
``cover_abort_load``               abort_mid_load, abort_signatures  sample_abort_signatures, sample_abort_fill
``cover_abort_sweep``              abort_mid_sweep                   sample_abort_mid_sweep
``cover_abort_results``            abort_scan, abort_list            sample_abort_scan, sample_abort_list
``cover_abort_drain``              abort_before_completion           sample_abort_before_completion
``cover_abort_complete``           abort_before_completion           sample_abort_before_completion
``cover_abort_cq_wait``            abort_cq_wait                     sample_abort_cq_wait
``cover_abort_after_issue``        abort_after_issue                 sample_abort_after_issue
``cover_active_above_length``      corner_list_overflow              sample_corner_list_overflow
``cover_back_to_back_length``      back_to_back                      sample_back_to_back
``cover_cq_full``                  cq_full                           sample_reset_cq_wait, sample_abort_cq_wait
``cover_ring_wrap``                ring_wrap                         sample_ring_wrap
``cover_halt``                     completion_error                  sample_completion_error
=================================  ================================  ================================================

Engine (``dmn_engine_checker``). The pass points count sequencer and source
tokens of each mode. The exit points count convergence records whose largest
magnitude of d is at or below the exit threshold, before the sweep limit and
at it.
γ̂ to zero counts accepted updates that take a non-zero γ̂_k to exactly zero.
The two rejection points split the rejected updates by the sign of c, so
``cover_rejected_denominator`` counts 1 + dc ≤ 0 with c > 0.
``cover_q_saturated`` counts results whose q = bᴴΣ_y b was clipped.

=================================  ================================  ================================================
point                              covariance top                    sample top
=================================  ================================  ================================================
``cover_pass_fused``               bitexact_k64_l16_a                sample_bitexact_a
``cover_pass_final``               bitexact_k64_l16_a                sample_bitexact_a
``cover_pass_sy``                  bitexact_k64_l16_a                sample_bitexact_a
``cover_pass_build``               (not in this top)                 sample_bitexact_a
``cover_pass_scale``               (not in this top)                 sample_bitexact_a
``cover_early_exit``               early_exit_sweep2                 sample_corner_rejected, sample_sigma_y_saturates
``cover_exit_at_limit``            early_exit_at_limit               sample_exit_at_limit
``cover_gamma_to_zero``            corner_gamma_to_zero              sample_corner_gamma_to_zero
``cover_rejected_c``               stale_gamma_rejected              sample_corner_rejected_c
``cover_rejected_denominator``     corner_rejected                   sample_corner_rejected
``cover_q_saturated``              corner_q_saturated                sample_corner_q_saturated
``cover_sigma_y_scale_saturated``  (not in this top)                 sample_sigma_y_saturates
=================================  ================================  ================================================

Bus, DMA, stream and power. The response points count R beats and B
responses by code. The memory model gives EXOKAY only as a failed transfer
(read data zeroed, write dropped), which is not what a slave means by it, so
there is no EXOKAY point. ``cover_page_split`` counts bursts that a client
request cuts at a 4 KB boundary with beats left over. ``cover_owed_two``
counts cycles in which the stream front end owes two or more frames.

=================================  ================================  ================================================
point                              covariance top                    sample top
=================================  ================================  ================================================
``cover_read_okay``                bitexact_k64_l16_a                sample_bitexact_a
``cover_read_slverr``              bus_error_signature               sample_bus_error_signature
``cover_read_decerr``              bus_error_sigma_y_decerr          sample_bus_error_signature_decerr
``cover_write_okay``               bitexact_k64_l16_a                sample_bitexact_a
``cover_write_slverr``             bus_error_results                 sample_bus_error_results
``cover_write_decerr``             bus_error_results_decerr          sample_bus_error_results_decerr
``cover_page_split``               page_split                        sample_page_split
``cover_owed_two``                 (not in this top)                 sample_owed_two
``cover_early_tlast``              (not in this top)                 sample_early_tlast
``cover_missing_tlast``            (not in this top)                 sample_missing_tlast
``cover_fill_disabled``            (not in this top)                 sample_early_tlast
``cover_gate_ctrl_open``           gate_wake                         gate_wake_sample
``cover_gate_ctrl_close``          gate_close                        gate_wake_sample
``cover_gate_dma_open``            gate_wake                         gate_wake_sample
``cover_gate_dma_close``           gate_wake                         gate_wake_sample
``cover_gate_sig_open``            gate_wake                         gate_wake_sample
``cover_gate_sig_close``           gate_wake                         gate_wake_sample
``cover_gate_source_open``         gate_wake                         gate_wake_sample
``cover_gate_source_close``        gate_wake                         gate_wake_sample
``cover_gate_engine_open``         gate_wake                         gate_wake_sample
``cover_gate_engine_close``        gate_wake                         gate_wake_sample
``cover_gate_writer_open``         gate_wake                         gate_wake_sample
``cover_gate_writer_close``        gate_wake                         gate_wake_sample
=================================  ================================  ================================================
