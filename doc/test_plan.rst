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
datapath's token order, the scalar element's handshake and the clock
gates' enables throughout. On the free clock they also assert that the
engine's gate is never closed in a cycle in which a valid flag of the engine
is set, in the token delay line, the triangles' read stages, the row
broadcast, any lane or column, the adder tree, the scalar element and its
multipliers and divider, or the sequencer. They assert the same of every
cycle in which the engine's in-flight indication, the sequencer's busy flag
and its done pulse are all low.

The memory model also checks the master's side of the bus from the ports
alone. Every VALID must stay high until its READY with the payload unchanged
(ID, address, length, size and burst, or data, strobes and WLAST), every
burst is INCR, aligned, at most 16 beats of 16 bytes and inside one 4 KB
page, and every write burst carries exactly AWLEN + 1 data beats with WLAST
on the last one. The outstanding transfers must stay within the limits that
the interface chapter gives in section AXI4 master: 32 read beats for each
read ID, eight read bursts and eight write bursts, a write counting until
its response. The testbench adds the ID values, AxCACHE and AxPROT, and
RREADY and BREADY high from the second cycle after the block leaves reset.

The model also checks what follows an error response (SLVERR or DECERR on R
or B). One new AR and one new AW address may still appear in the next cycle.
After that only the job's completion write may appear, and only once every
transfer the job started has completed. The job ends with the completion's
write response, which the model knows by its write ID, so the check needs no
probe of the block. A failed completion write halts the engine, and then no
address may appear until the host's CTRL write that sets ENABLE again. Every
top-level test prints how many windows it checked and how many addresses
came in the cycle after the response (``MEASURE axi_error_windows``). With
the model edited for one run to allow no address in that cycle, the check
failed ``bus_error_sigma_y_decerr`` and ``idle_after_bus_error``, in each of
which a Σ_y read appears in the cycle after the response. No test so far has
had an AW address in that cycle, so only the AR half of the allowance has
been exercised.

The sample top adds a stream source that runs from frame files, with random
gaps, holds, frames of the wrong length and no reset of its own, so it keeps
running across a reset of the block. Its checker asserts the AXI4-Stream
rules.

In the sample top the testbench also watches the engine's Σ_y write port and
compares each wordline written with the model's triangle. It judges every
job by the status of its completion entry as the entry goes out on the bus,
so it follows the aborts and bus errors that a random stream draws at run
time, and a completion write that fails. The rules are those of the
interface and datapath chapters:

==============================  ================================================
job                             Σ_y writes
==============================  ================================================
not run (parameter error)       none
ended OK, or failed after its   each present wordline exactly once, all before
sweeps began                    the first γ̂ write
failed before its sweeps        each present wordline at most once
any sample job that ran         none before the last beat of its first frame
                                is taken, so none when it fails before or
                                during that frame
aborted                         none later than the cycle after the abort acts
stream error                    counted only
==============================  ================================================

Every value written must match the triangle, except in a covariance job
that ends with a bus error, whose Σ_y data may have come with the error.
``+SY_CHECK=1`` turns the check on in the covariance top.

The check watches the first bank of each context, which holds AP 0 of a
cell-free job and the only AP of an ordinary one. A cell-free sample job
fills its banks frame by frame, so the rules above apply to its first frame
and AP 0's triangle. A frame of a later AP is identified by its place among
the job's frames, and its writes are only checked for their bank: a job in
context 0 with four APs fills the first bank of context 1 with AP 3. The
Σ_y of banks 1 and 2 is not watched, and the later APs' triangles are judged
only through the job's bit-exact results.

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
                       backpressure, reset in mid-traffic; with RX_BURSTS = 4
                       and BURST_QUEUE_DEPTH = 3, a single client keeping
                       four bursts in flight
tb_job_ctrl            job controller with two contexts and the signature store
                       against units and a DMA that answer after random
                       delays: random aborts, bus errors, illegal descriptors,
                       completion-write errors and halts, one to three
                       signature sets; every fetched descriptor ends in one
                       completion of the right status or in a halt, sweeps
                       start only on the job's valid set, a load ends within
                       1,500 cycles, and the job rules hold in the bound
                       checkers (runs job_ctrl_1 and job_ctrl_2)
tb_stream              stream front end and builder: every shift, back-to-back
                       beats at L = 8 and 32, early and missing tlast, frames
                       owed, drop-all while STREAM_ENABLE is clear, a fill
                       started with the stream disabled, reset in mid-frame,
                       a job that never filled ending in the cycle an owed
                       tlast is dropped; two contexts with none, one and two
                       dropped frames between their frames, and the first
                       job ending before or inside its frame while the
                       second waits; STREAM_ENABLE cleared in mid-frame of
                       one job, while both contexts fill, while the second
                       job takes its frame after the first ended, and
                       between a cell-free job's frames, each fill ending
                       with a stream error and the next job taking its own
                       frame (also at one context, run
                       ``stream_16_one_context``)
=====================  ========================================================

Formal proofs
-------------

``make formal`` runs every SymbiYosys task under ``dv/formal`` side by side
and fails unless each one ends PASS. Each proof instantiates its unit in a
small harness, which constrains the inputs to the protocol the unit relies
on and keeps whatever account the properties need (a counter, a free choice
of one queue entry or one data beat, a model of the memory). The proofs run
at small sizes. The DMA engines keep the package's bus sizes (three read and
two write clients, 16-beat bursts, two ID bits), with two outstanding bursts
and requests of at most 6 beats. The delivery tasks take requests of at most
4 beats and one queued burst a client, and the read ones start every request
in the last eight beats of a page, so that short requests are cut too. An
unbounded proof holds in every reachable state. A bounded one holds for the
stated number of cycles from reset and says nothing beyond them. Every
property of the table is also an assertion in the unit's bound checker, so
it runs in every simulation that holds the unit. The auxiliary invariants
that some harnesses add to close their proofs, which tie the harness's
account to internal state, are not.

The delivery proofs of the DMA engines are k-inductions of depth 1. The
harness numbers each client's beats as the client will see them, picks one
beat freely and follows it to its FIFO slot, and states invariants that tie
its account to the engine's state: the receive or transmit FIFO holds the
next beats in order, the room and claim counters match the beats promised,
the track FIFO holds one entry for each granted burst, and the discard count
equals the bursts granted before the last flush that still owe beats. The
read delivery runs as one task for each client, whose beats and invariants
that task follows. With the read discard count two too high (mutant M32)
applied to a copy of the RTL, all three of these tasks fail.

The read engine's last flag has no such invariants and is checked apart, in
the bounded task ``last`` of 14 cycles. The task ``cover`` of the same
harness shows that 14 cycles reach, for each client, a flush that meets
bursts of that client on the bus, a new request after it and the last beat
of that request delivered. The trace needs all 14 cycles. The ``last`` task
takes six to eight minutes on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 40 16 20 12 12

   * - property
     - unit
     - size
     - engine
     - depth
   * - Order kept, level matches the pushes and pops taken, flags agree
     - dmn_fifo
     - depth 1, 3 and 4, 4-bit words
     - abc pdr
     - unbounded
   * - Order kept, level, flush empties the queue
     - dmn_dma_burst_queue
     - depth 1, 2 and 3, 4-bit entries
     - abc pdr
     - unbounded
   * - One grant to a requester, with its data; a client that keeps asking is granted within CLIENTS grants
     - dmn_rr_arbiter
     - 2, 3 and 4 clients
     - abc pdr
     - unbounded
   * - Bursts stay inside their 4 KB page, follow each other without gap and add up to the request, last flag on the last
     - dmn_dma_request
     - package sizes
     - abc pdr
     - unbounded
   * - AR and queued bursts inside 4 KB, RREADY high from the second cycle after reset, outstanding bursts bounded and equal to the bus's count
     - dmn_axi_dma_rd
     - BURST_QUEUE_DEPTH 2, RX_DEPTH 16
     - abc pdr
     - unbounded
   * - Every client gets its own beats in order and no extra beat, also after flushes and with several requests in flight
     - dmn_axi_dma_rd
     - BURST_QUEUE_DEPTH 1, RX_DEPTH 16, one task for each client
     - smtbmc yices, k-induction of depth 1
     - unbounded
   * - The last beat of every request is marked, and no other
     - dmn_axi_dma_rd
     - BURST_QUEUE_DEPTH 1, RX_DEPTH 16
     - abc bmc3
     - 14 cycles
   * - AW inside 4 KB, AW and W bursts in grant order with the granted length, WLAST on the last beat, BREADY high, every BVALID counted once against its own ID
     - dmn_axi_dma_wr
     - BURST_QUEUE_DEPTH 2, TX_DEPTH 16, W_QUEUE_DEPTH 2
     - abc pdr
     - unbounded
   * - Each client's beats leave in push order, also after a flush drains the rest, and the W register sends the beat it loaded
     - dmn_axi_dma_wr
     - BURST_QUEUE_DEPTH 1, TX_DEPTH 16, W_QUEUE_DEPTH 2
     - smtbmc yices, k-induction of depth 1
     - unbounded
   * - The sticky bus error follows the error responses until cleared, no grant after an error response or in a flush cycle, RREADY and BREADY held high
     - dmn_axi_dma
     - default parameters
     - abc pdr
     - unbounded
   * - Two contexts: a read response is charged to the context of the oldest burst of its ID, each context's count of bursts awaiting data holds exactly that context's bursts, and an idle context has none
     - dmn_axi_dma_rd
     - BURST_QUEUE_DEPTH 2, RX_DEPTH 16
     - smtbmc yices, k-induction of depth 4
     - unbounded
   * - Two contexts: every beat a client takes is owed to a request of its context and arrives in order among that client's beats of that context
     - dmn_axi_dma_rd
     - BURST_QUEUE_DEPTH 1, RX_DEPTH 16
     - abc bmc3
     - 13 cycles
   * - Two contexts: every W beat carries the client and context of the burst it belongs to
     - dmn_axi_dma_wr
     - BURST_QUEUE_DEPTH 1, TX_DEPTH 8, W_QUEUE_DEPTH 2
     - abc bmc3
     - 11 cycles
   * - Two contexts: a write response is charged to the context of the oldest burst of its ID, each context's count of bursts awaiting a response holds exactly that context's bursts, and an idle context has none
     - dmn_axi_dma_wr
     - BURST_QUEUE_DEPTH 2, TX_DEPTH 16, W_QUEUE_DEPTH 2
     - smtbmc yices, k-induction of depth 4
     - unbounded
   * - One context, the queue driven as the job controller of one context drives it: tready, the beats taken, the fill and the drop count equal those of the owed-frame count cycle for cycle, which neither wraps nor goes below zero (also when a frame is added as an owed tlast is dropped), at most M·L beats a job
     - dmn_stream_rx
     - 16-lane build, L 1 to 16, M 1 to 256
     - smtbmc yices, k-induction of depth 6
     - unbounded
   * - Two contexts: tready low in reset and while no job holds a frame, high while a frame flows to a context with room; each context owns at most one entry, the older owner is at the head, the drop count follows the drops pushed, the flushes and ends of jobs and the dropped tlasts; a flushed job owns no entry from the next cycle, and the flush or end of one job leaves the frame flowing to the other in place (task two_end); a beat is taken only for the head owner, and a dropped frame feeds no context
     - dmn_stream_rx
     - 16-lane build, L 1 to 16, M 1 to 256
     - smtbmc bitwuzla, bounded
     - 7 cycles from reset
   * - One and two contexts: a fill that is running while STREAM_ENABLE is 0 and whose job is not flushed ends, with its fill error in the next cycle (``disabled_fill_ends`` in all three tasks)
     - dmn_stream_rx
     - 16-lane build, L 1 to 16, M 1 to 256
     - as the two rows above
     - unbounded at one context, 7 cycles at two

With two contexts the engines have harnesses of their own
(``dmn_axi_dma_rd_contexts`` and ``dmn_axi_dma_wr_contexts``). Each request
puts its context into the top address bit. The engines never read that bit
and no 4 KB cut reaches it, so every AR and AW burst shows on the bus which
context asked for it, and the memory model keeps that context with each
burst it owes, apart from the engine's own bookkeeping. For each ID the
harness lists the bursts in the order the engine counts them (the one in
the AR or AW register, those on the bus, and the one whose last beat or
response sits in the engine's response stage) and asserts that
``dmn_dma_ctx_track`` holds the same contexts slot by slot. The induction
also needs the cut request and the queued bursts to keep the context bit of
their address, and the outstanding count to equal the bursts listed. Those
are the ``charge`` tasks.

The read harness's ``client`` task checks delivery. The memory model also
writes each beat's context into a data bit and marks one freely picked
beat, and the harness numbers each client's beats per context, afresh from
that context's flush. A beat a client takes must be owed to a request of its
context and must carry its number there. abc pdr found no answer to this in
nine minutes, nor in six with all but one client idle. A k-induction of
the owed-beat check alone, with invariants that tie the receive FIFO's
context tags, the room, discard and per-context counts and the beats still
owed to the harness's account, held for its first 4 cycles, but its
induction step had no answer after five minutes at depth 1 or ten at
depth 4. Again, abc pdr had no answer after 18 minutes, and a k-induction
of depth 16 with the ``charge`` invariants alone fails its induction step on
receive FIFO contents that no run can reach. So the task is a bounded check
of 13 cycles from reset. That depth just reaches a flush followed by a new
request of the same context: the ``cover`` task finds, for every client and
context, a flush that meets bursts of the context in flight, a request of
that context after it and a beat delivered to that request, also with a
beat of the flushed bursts dropped after the new request was taken. Each of
these traces needs all 13 cycles. Longer sequences, such as a second flush
of the same context, lie beyond the bound, and the DMA checker's
``client_beat`` checks them in simulation. The task takes three to four
minutes on a loaded machine, and the step from 12 to 13 cycles costs most of
that.

The write harness's ``client`` task models each client as feeding the beats
of its requests in order, with at most two requests owing beats, and marks
every beat with its client and context. Each beat on W must carry the
client and context of its burst, the context being the one in the granted
burst's address. The transmit FIFO of the result client is cut to 8
entries, which is enough for the harness's requests of at most 4 beats.
This task too is bounded, to 11 cycles. abc pdr had no answer after 18
minutes, and a k-induction of depth 16 with the ``charge`` invariants fails
its induction step, as for the reads. The ``cover`` task shows that 11
cycles reach a flush that meets a burst of the context whose address was
taken, a request of that context after it and a W beat fed for that request,
for every client and context. Each of these traces needs all 11 cycles. With
the full transmit FIFO and two queued bursts, a depth of 12 had not finished
after four minutes. The task takes about three minutes on a loaded machine.

As deliberate test bugs we broke each of these properties in a scratch copy
of its harness (the other context put in place of the burst's, or the
other context's idle flag tested), and each copy fails within 5 to 8 cycles
of reset. The simulation copies are ``rd_error_charged_to_burst``,
``wr_error_charged_to_burst``, ``rd_ctx_count_exact`` and
``wr_ctx_count_exact`` in the DMA checker, ``w_context`` in the write
checker, and the existing ``client_beat``, ``idle_means_nothing_outstanding``
and ``ctx_idle_means_done``. In a scratch copy of the checkers with the read
charge, the write count and the W context compared against the other
context, the ``axi_dma`` unit run fails on all three. With the checkers as
committed, the ``axi_dma`` and ``axi_dma_one_context`` unit runs pass, and so
do ``ctx_bus_error_list_job1``, ``ctx_pair_k64_l16_b``,
``ctx_abort_results_job0``, ``sample_ctx_bus_a_b_sweeps`` and
``sample_ctx_random_b``.

The harnesses rest on these input rules, which the checkers assert in
simulation where the unit's own ports show them: request addresses are
beat-aligned, the burst queue is pushed only with room and popped only with
a head, and the memory answers only IDs in use, returns each ID's bursts in
address order with RLAST on the last beat, and sends BVALID only after the
burst's address and last data beat. The engines' proofs take request
addresses in the first 4 KB page, because the cut reads only the page
offset, and the request proof covers all 32 address bits. A read client
may make its next request as soon as the engine takes it, so that several of
its requests are in flight. Beats are not compared from an error response
until the next flush, because the error drops them. The proofs are of safety
only. That every request is eventually served is left to the simulations.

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
bus readies            ARREADY, AWREADY and WREADY high in every cycle with
                       no memory latency, and high only in every other
                       cycle, on the same two jobs (``axi_ready_always``,
                       ``axi_ready_toggle``)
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
APB port               transfers with no idle cycle between them, in every
                       order of read and write over pairs of registers;
                       every PSTRB value on every read-write register, and
                       on the write-one-to-clear bits that a parameter
                       error, an OK job with a flag and a completion-write
                       halt leave; ABORT with every partial strobe naming a
                       running job, which must go on until a full write
                       aborts it; a transfer of each kind set up on every
                       edge from the assertion of reset to four cycles after
                       the block leaves it; walking ones and zeros on PADDR,
                       PWDATA and PSTRB; 20,000 random transfers with random
                       gaps, PPROT and PSTRB, and the same traffic beside
                       three jobs for as long as they run
full build             cycles per steady-state update at L = 100; Σ⁻¹ reads
                       and writes per update at L = 128
=====================  ========================================================

The APB tests (``apb_*`` and ``sample_apb_*``) check every transfer against
a register model in the testbench. The model knows each register's access
type, reset value and defined bits, the writes that are refused, and the
pointer resets of RING_SIZE and CQ_SIZE. It compares PSLVERR on every
transfer and PRDATA in the defined bits of every register it knows. The
Registers section does not say what the other bits read, so they are not
compared. Beside jobs the model knows only the registers that no job
changes and that the traffic may write, and its writes are bent so that
they neither start, stop nor clear anything the job thread checks (a full
ABORT write without REQUEST, a pointer write with no strobe). The bus model
holds PSEL from an access phase into the next setup phase when the next
transfer is already waiting, and drives random PWDATA in reads.

A checker at the port (``dmn_apb_port_checker``) asserts that every
transfer set up out of reset completes with no wait state, with PSLVERR and,
on a read, PRDATA known. It also counts back-to-back transfers and setup
phases in reset and in the first cycle after it, and each test fails unless
its case was reached. The interface chapter gives no completion time for a
transfer set up while the block is in reset. The release RTL completes it on
the second edge after the block leaves reset, after one wait state in the
first cycle out of reset, and ``apb_reset_edge`` accepts completion up to
that edge.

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
                       while the stream is disabled, then realignment;
                       STREAM_ENABLE cleared by a CTRL write before the
                       first beat, in mid-frame and near the last beat, with
                       the source paused or sending, at one context
                       (``sample_stream_clear_*_one_context``), and a job
                       queued behind an early tlast at one context
                       (``sample_early_tlast_queued_one_context``), each
                       such job ending with STREAM_ERROR and the next job
                       bit-exact after realignment; reset
                       in mid-frame with the source running; a beat and an
                       APB access in the first cycle after reset; no bubble at
                       L = 8 and 32; two frames owed while the source is held
early exit             stop after sweep 2 and 3 of 6 on both builds; a
                       threshold equal to the sweep's largest \|d\| and one LSB
                       below; exit and limit in the same sweep; the next job
                       unaffected
abort and errors       an abort in every phase of both tops (in the sample
                       top also before and during the fill and in the scale
                       pass); AXI errors on the descriptor, signature, result
                       and list transfers of the sample top (DECERR on a
                       signature read and a result write), with the frame
                       owed dropped; a parameter error just outside each end of
                       every field's range on both builds, and a sample job
                       with a bad Σ_y pitch and base, fields that only the
                       covariance top uses; a completion-write error with a
                       queued job
reset                  a reset in every phase of both tops (in the sample top
                       also in mid-frame with the source running), under
                       traffic, then an access on every port in the first
                       cycle after it
APB port               the APB tests of the covariance top, with the sample
                       top's jobs and STREAM_ENABLE left clear by the
                       traffic
random job streams     fixed-seed streams of random jobs with aborts, bus
                       errors, holds and stalls in ``make test``, in both
                       tops; longer ones in ``make random-long``. At two
                       contexts ``ctx_random_faults_a`` and ``_b`` and
                       ``sample_ctx_random_faults_a`` and ``_b`` plant every
                       kind of fault: aborts, stale aborts, bus errors on the
                       descriptor, signatures, Σ_y rows (covariance top),
                       list and a record, parameter errors, halts, frames of
                       the wrong length (sample top) and queue holds
bus readies            as in the covariance top
                       (``sample_axi_ready_always``,
                       ``sample_axi_ready_toggle``)
power                  no signal outside the register file changes over 10,000
                       idle cycles after reset, a job, a bus error and an
                       abort; every gate opens in the cycle of its unit's
                       first event; register writes in the cycles around a
                       gate closing; operand isolation at L = 32; a job with
                       test_mode high; in the sample top, no edge on the
                       front end's or the builder's gated clock while an
                       aborted job's frame is owed with the source paused
                       (``sample_abort_idle``, 10,000 cycles), and exactly one
                       front-end edge, none of the builder's, when the rest
                       of that frame is dropped (``sample_abort_idle_drop``);
                       the share of the fill in which the engine's clock
                       runs, in a job of K = 256, L = 128 and M = 32 on the
                       full build, with the stalls and stream gaps of
                       sample_bitexact_a (``sample_gate_fill_l128``)
=====================  ========================================================

Two job contexts
----------------

From release 1.1 the block holds two jobs at once, one in each context, and
interleaves their passes on the one datapath. The model still runs one job
at a time, so the testbench holds every job to the model's result for that
job alone: its completion fields, active list and convergence records must
be bit-exact whatever the other context does, also when the other job is
aborted, fails on the bus or is held by a full completion queue. With two
jobs in flight completions can come out of ring order, so the testbench
matches each entry to its job by the ring pointer (index and wrap) and
checks it against that job. A build with one context (``DMN_ONE_CONTEXT``,
``one-context`` in the build field of a test list) must keep release 1.0's
order and cycle counts, and there an entry out of ring order fails the test.

Every job of a test has its own memory region, so the testbench tells the
jobs' transfers apart by address: Σ_y reads, list and record writes, and
error responses by the address of the burst they answer. Descriptors are
told apart by ring slot. Two jobs are taken to sweep together when the later
job writes its first convergence record before the earlier job writes its
last one, and the two-context tests require that of every pair they name.
With one context they require instead that the later descriptor is fetched
only after the earlier completion's response.

Rules the tests rely on
~~~~~~~~~~~~~~~~~~~~~~~

* When both contexts are free, context 0 takes the next descriptor, so the
  first of two jobs queued together runs in context 0 and the second in
  context 1.
* A job whose signature set (tag, base, K and L) is resident or being loaded
  starts at once. Its Σ_y fill may begin while the other job is still
  loading the set, and the set is read only once for both.
* A job with another set waits in its context, with phase 10 in its bank,
  until the other context holds no job, and no further descriptor is
  fetched while it waits. If the load it waits on ends without a valid set,
  it loads the set itself.
* Completions are written in the order the jobs end. A full completion
  queue holds only the context whose job has ended, and the other context
  goes on sweeping.
* An abort acts on whichever context holds the named ring pointer, also on a
  job waiting for its signature load, and a bus error fails only the job
  whose transfer received it. The other job's results stay bit-exact.
* A failed completion write halts both contexts. The job in the other
  context is stopped too and writes no entry, and both descriptors count as
  consumed. Once the host clears ERROR.HALT and sets CTRL.ENABLE, the next
  descriptor runs and its entry takes the slot that failed.
* Reset clears both contexts, and both banks read zero after it.
* The idle rule is unchanged: after two-context traffic no flop outside the
  register file toggles over 10,000 cycles.

The per-context registers are the banks of the interface chapter, context 0
at 0x100 and context 1 at 0x140, and a build with one context reads zero in
the second bank. BUILD.CONTEXTS (bits 10:9) reads zero on a register file
without the banks, as in release 1.0. The release-1.0 tests then leave the
banks unchecked, and every two-context test fails.

Two release-1.0 tests change with two contexts. The random streams
(``+TEST=stream``) arm their error plans between jobs, which cannot work
once a job is fetched before the previous completion, so at two contexts
both tops run them through a checker of the two-context rules. It follows
every job on the bus and checks the following:

* Descriptors are fetched in ring order, one at a time, after the one
  before has arrived, and only while a context is free.
* A signature load starts only for a job in a context that has passed its
  check and needs the set. A job older than it in the other context must be
  on the same set and have failed (its load then counts as failed, and the
  younger job loads the set itself). The loader must not find its set
  resident and valid, and a load that its job does not give up reads all K
  users. The set becomes resident when the last beat lands well before any
  abort of the loader.
* Entries are written in the order the jobs end. The bus shows the end
  exactly only for a job that ends well (its last result-write response)
  and for one that fails its check (its descriptor's last beat), so only
  such pairs are compared, with a margin of 16 cycles. Ties are left to
  ``ctx_end_order``. No entry is issued before the last read and write
  response of its job.
* Each entry is matched to its job by ring pointer. Its status must be one
  of the job's own causes (a parameter error, an error response on one of
  its transfers, an abort naming it), the first to land within 16 cycles,
  or the model's status where there is none. An OK or parameter-error entry
  equals the model's, and an OK job's list and records equal the model's
  run of that job alone. Stale aborts name a pointer that no job in the
  ring holds and must have no effect.
* A failed completion write halts the engine with both contexts stopped:
  STATUS, CTRL, ERROR, INT_STATUS, CQ_TAIL, RING_HEAD past every fetched
  descriptor, and phase 9 in both banks. The job in the other context
  writes no entry and its Σ_y is judged as for a bus error. The host clears
  the halt and the stream goes on from RING_HEAD.
* Every job's Σ_y writes are checked as for one context, with the writes
  of the covariance top charged to the job that holds the writing context
  until its triangle is complete, and after that to the job whose Σ_y rows
  were read last. In the sample top they go to the job whose frame ended
  last.

Planned bus errors go to the job's own addresses: its descriptor, its set's
signatures (lifted after the first error response, and charged to whichever
job loads the set then), its Σ_y rows (covariance top only), one list entry
or one record. In the random streams of the sample top a job planned to
halt the engine runs alone. The ``sample_halt_*`` tests below halt it beside
a job that waits for its frame, takes it or sweeps.

In ``completion_error_queued`` the queued job sits in the other
context when the completion write fails, so it is stopped with the halt and
the test expects RING_HEAD past both jobs.

While two jobs run, each bank must show its own job's shadow parameters,
JOB_TAG shows the job checked last, and STATUS.PHASE shows the phase of the
older job's context. After a completion no bank may still hold the job.

Tests
~~~~~

=====================  ========================================================
group                  tests (``ctx_*`` in the covariance list)
=====================  ========================================================
bit-exact pairs        two jobs on one set at K = 64, L = 16 (one from a
                       random initial state, one at one context); at
                       L = 100 and L = 128 on the full build; K = 256 from
                       reset with no resident set, the second filling before
                       the first ends a sweep; a short job queued behind a
                       long one, which must complete first
set change             a ring of three with a new set in the middle: the
                       second waits, the third shares its set, is fetched
                       only after the first ends and sweeps with the second;
                       two signature loads in all
pair of updates        two jobs at L = 100, full build: each context's
                       update interval while both sweep holds exactly one
                       update of the other, at most 270 cycles
abort by phase         each context in fetch, check, waiting for its set,
                       signature load (the other waiting on that load), Σ_y
                       fill, sweeps, results, drain and completion-queue wait
abort by cycle         each context on 40 consecutive cycles and on 30 cycles
                       37 apart from 300 cycles into both contexts' sweeps,
                       with a reset between runs
bus errors             descriptor, signatures, Σ_y, list and record of each
                       context; only that job fails and only it sees an
                       error response
end order              a job that fails its check submitted on each of 51
                       cycles around the end of a running job: entries in
                       the order the jobs end, the older first where both
                       end in one cycle (a failed check ends two cycles
                       after its descriptor arrives)
completion queue       a queue of one held with one context finished while
                       the other sweeps, and with both finished; a failed
                       completion write with both contexts busy, then
                       recovery
reset and idle         reset while both contexts sweep with an APB read in
                       the first cycle after it, then two jobs that must
                       reload the set; 10,000 idle cycles after two jobs
Σ⁻¹ accesses           ``ctx_perf_access_l128``: two jobs at L = 128 on the
                       full build (K = 256, two sweeps and one) queued
                       together. Each context's updates are counted apart,
                       from one read of wordline 0 by its fused pass to the
                       next. Every update must read each of the 64 wordlines
                       exactly once, from the macro or from its written flag,
                       and write all 64 exactly when the model's trace of that
                       job leaves a non-zero rank-1 term for it (the term of
                       update u is written in update u + 1). The width and
                       depth of the Σ⁻¹ RAM give each context's share of the
                       full matrix, which must be at most 55%.
signature retry        ``ctx_sig_retry``: job A loads set S1 and job B, also
                       on S1, waits in phase 3 on that load. The signature
                       data are held until B shows phase 3, and the fourth
                       signature burst that A issues after that fails.
                       Nothing else is queued, so B can only complete by
                       loading S1 itself. B must match the model, and
                       exactly one whole set must be read after the cycle
                       that follows the error response.
port-level pair        ``ctx_port_pair_k64_l16``: two jobs on one set that
                       must both show phase 4 in their banks at one time.
                       Only ports and registers are read, so the test runs
                       on a netlist (section Netlists).
                       ``ctx_port_pair_sigs_k64_l16`` does the same with
                       the jobs at S = 2 and 8.
set race               ``ctx_set_race_abort`` and ``_error``: job A loads S1
                       with its signature data held, and B, also on S1, has
                       its descriptor held. B's descriptor is let go, and A
                       is aborted, or takes an error response on its first
                       signature burst, a fixed number of cycles later. The
                       delay steps by one cycle per run over 19 and 21 runs,
                       with a reset between runs, so that the failure falls
                       from before B's last descriptor beat to 17 cycles
                       after it, across the cycle of B's check. A must end
                       ABORTED or BUS_ERROR and B must match the model, with
                       exactly one whole set read after the failure. A run
                       in which B has not completed within four times its
                       cycle budget fails with the offset and both phases.
early halt clear       ``ctx_early_clear_job0`` and ``_job1``: three jobs on
                       one set are queued. The completion write of the job
                       that ends first fails, while a record write of the
                       other job is held without its response. Software
                       writes ERROR.HALT before STATUS.HALTED is 1. For 500
                       cycles no descriptor may be read, RING_HEAD must stay
                       at 2 and the engine must not report the halt. Once
                       the record write has its response the engine must
                       halt (STATUS.HALTED, ERROR.HALT, INT_STATUS.ERROR,
                       CTRL.ENABLE cleared, phase 9 in both banks, CQ_TAIL
                       at 0). After a clear and CTRL.ENABLE the third job
                       must match the model in queue slot 0. In ``_job0``
                       context 0 fails, in ``_job1`` context 1.
halt clear sweep       ``halt_clear_sweep``: a job that fails its check (a
                       sweep limit of 0) with rings of 8, whose completion
                       write gets SLVERR. A full write of ERROR = 0x1 has its
                       access phase on each cycle from 4 before to 12 after
                       the response's BVALID and BREADY cycle, one run an
                       offset with a reset between runs. Right after the
                       clear and 200 cycles later ERROR.HALT, STATUS.HALTED,
                       PHASE and CTRL.ENABLE must show the halt untouched
                       (1, 1, 9, 0) or ended as a whole (0, 0, 0, 0), never
                       a mix, with INT_STATUS.ERROR and irq as the chapter
                       gives them, no halt left by a clear before the
                       response, and at least one offset that releases.
                       After the recovery the next job must match the model
                       in queue slot 0. ``_swept`` fails a job that ran a
                       sweep, ``_other`` halts with a job sweeping in the
                       other context, which must write no entry, and
                       ``_one_context`` runs on the one-context build.
=====================  ========================================================

Sample top with two job contexts
--------------------------------

With two contexts, the sample top can hold one job that sweeps while the
next job takes its frame. The tests rely on the following behaviour of the
interface chapter (sections Sample stream and Two job contexts):

* Frames arrive in ring order, one for each descriptor the engine consumes.
  The front end keeps a queue of frame owners in job order, and each entry
  either delivers the next frame to a context or drops it.
* A job whose set equals the one the other context holds or loads starts its
  fill at once. Only one fill runs at a time, so the second job's frame can
  start only after the first job's last beat.
* While a frame flows to a context, smp_tready is high in every cycle, at
  every L, whatever the other context does. At L = 100 the sweeping context
  pauses for most of the other's fill to make this possible.
* A job that has no context yet takes no beat. With no job queued and
  nothing owed, smp_tready is low.
* A job that fails turns only its own entry, or the rest of its own frame,
  into a drop, from the cycle after its flush. A parameter error or an abort
  of the second job never takes the first job's frame away, and the job
  after it takes its own frame.
* Completions are written in the order the jobs end, so the testbench
  matches each entry to its job by ring index and wrap bit.

The testbench judges the Σ_y writes of each job by frame. The scale pass of
a frame starts two cycles after its last beat and ends long before the next
frame can end, so every Σ_y write belongs to the job whose frame ended last,
and a cell-free job's frames are told apart by their order (AP 0 first).
The context of a job is the one whose Σ_y set it writes, and the first γ̂
write of that context marks the job as sweeping. The rules are those of the
table above: every present wordline exactly once, with the model's value,
before the job sweeps, for a job that ends well; at most once for a failed
job; none for a job that was not run; and none after the cycle following an
abort of the job. Stream errors are counted only.

All tests below use jobs of K = 64 and L = 16 on the 16-lane build unless
the table says otherwise. Jobs that are meant to run together share one
signature set (seed, base and tag) and differ in activity, level and M, so
that a frame delivered to the wrong job cannot match the model.

================================  ==================================================
test                              case
================================  ==================================================
``sample_ctx_second_frame_*``     two jobs queued together; the source holds after
                                  the first frame and sends the second one with no
                                  gaps once the first job sweeps, at L = 16 and, on
                                  the full build with K = 256 and one sweep, at
                                  L = 32, 64, 100 and 128. The second frame must
                                  end before the first job's completion, with no
                                  smp_tready bubble inside it, its first beat
                                  may wait at most FIRST_WAIT cycles (2 at L = 32
                                  and 64, where the window was released while the
                                  source held, one of them the port register's),
                                  and both jobs must match.
``sample_ctx_hold_*``             the source holds the second job's frame until
                                  the first job has completed, before the frame's
                                  first beat (``first``, L = 16) or in the middle
                                  of an antenna (``mid_frame``, beat 200 at L = 16
                                  and beat 300 at L = 32 on the full build). The
                                  first job must complete while the source holds,
                                  a beat inside the frame may wait at most
                                  READY_WAIT (2) cycles after the source resumes,
                                  one of them the port register's, and both jobs
                                  must match.
``sample_ctx_random_gap_*``       the source idles 75% of its cycles at random, so
                                  gaps of 16 cycles and more release the window
                                  while the first job sweeps. At least one beat
                                  inside the second frame must be refused, none
                                  may wait more than W cycles (8 at L = 16, 32 at
                                  L = 32 on the full build), and both jobs must
                                  match.
``sample_ctx_param_*``            job B fails its check while job A sweeps
                                  (``running``), waits for its frame (``waiting``,
                                  source held) or is in the middle of it
                                  (``in_frame``), and job C follows. In the
                                  ``_abort_first`` variants A is aborted as well,
                                  so frames 1 and 2 are dropped as one run and C
                                  takes frame 3. In ``_running_held`` the source
                                  holds B's frame, which is dropped, until A has
                                  completed, so A must sweep to its end while C
                                  waits behind the drop.
``sample_ctx_abort_running``,     job B is aborted in its context while A sweeps,
``_waiting``, ``_in_frame``,      waits for its frame or is in the middle of it,
``_set_wait``                     or, on a set of its own, waits in phase 10
``sample_ctx_no_context``         A and B hold both contexts, so C may take no beat
                                  before a completion is issued. smp_tready must
                                  be low with nothing queued and at the end.
``sample_ctx_abort_*``,           abort or record-write error of job A (sweeping)
``sample_ctx_bus_*``              while B is in the middle of its frame or sweeps,
                                  and abort or record-write error of B while A
                                  sweeps. The ``_lead`` variants run a short job
                                  first, so that A is in context 1 and B in
                                  context 0. The test checks that the failure
                                  landed while both jobs were where it meant them.
``sample_ctx_early_tlast_b``,     job B's frame ends early or lacks its tlast while
``sample_ctx_missing_tlast_b``    A sweeps: B ends with a stream error, A must
                                  match the model, and C takes its own frame once
                                  software has set STREAM_ENABLE again. With the
                                  missing tlast, smp_tready must be low inside
                                  frames in exactly two cycles of the whole test,
                                  those between B's beat M·L and its flush.
``sample_ctx_set_change``,        A on set S1, then B and C on S2 (or C back on
``sample_ctx_set_change_back``    S1): signature beats of the whole run, and C
                                  fetched only after A's completion
``sample_ctx_two_from_reset``     two jobs on one set from reset with no resident
                                  set, which is loaded once
``sample_ctx_random_a``, ``_b``   fixed-seed random streams of 16 jobs, up to
                                  three in flight, with aborts, record-write errors,
                                  parameter errors, frames of the wrong length and
                                  completion-queue holds. At least two jobs must be
                                  fetched while the job ahead holds its context.
``sample_ctx_sig_retry``,         ``ctx_sig_retry`` in the sample top, at K = 256.
``_frame_end``                    The source stops halfway through A's frame
                                  (``_frame_end``: 8 beats before its end) before
                                  A's signature read fails, and runs on in the
                                  cycle after the error response. The rest of A's
                                  frame must be dropped with no smp_tready bubble
                                  inside any frame, and B must reload the set and
                                  take its own frame, with its Σ_y checked. In
                                  ``_frame_end`` the tlast of A's frame must be
                                  taken before A's completion write appears on the
                                  bus.
``sample_ctx_port_pair_l16``      ``ctx_port_pair_k64_l16`` in the sample top,
                                  and ``sample_ctx_port_pair_sigs_l16`` the
                                  same at S = 8 and 2
``sample_ctx_set_race_abort``,    ``ctx_set_race_abort`` and ``_error`` in the
``_error``                        sample top. The source is held until A has
                                  failed, so A's frame is dropped whole and B
                                  takes its own frame, with its Σ_y checked.
``sample_ctx_early_clear_job0``,  ``ctx_early_clear_job0`` and ``_job1`` in the
``_job1``                         sample top. The stopped job has taken its whole
                                  frame, and the third job takes the next one
                                  after the clear. The Σ_y check closes the
                                  stopped job without a verdict, because it
                                  writes no entry.
``sample_halt_a_b_*``             The completion write of job A fails while job B,
                                  in the other context, waits with its frame held
                                  before its first beat (``_before_frame``), is
                                  held 300 beats into it (``_in_frame``), or takes
                                  it from a source with gaps (``_flowing``).
                                  ``_in_frame_lead`` puts a short job first, so
                                  that A is context 1's. Both contexts must halt
                                  with phase 9 in both banks, no entry for A or B,
                                  RING_HEAD past both and the next job not
                                  fetched. The rest of B's frame must be taken
                                  through its tlast while halted, with no beat
                                  refused and neither the front end's nor the
                                  builder's clock running but for the dropped
                                  tlast, and smp_tready must then stay low for 200
                                  cycles with the next frame offered. After the
                                  clear and CTRL.ENABLE the next two jobs must
                                  match the model on the frames that follow, in
                                  queue slot 0, one of them in B's context.
``sample_halt_*_sweeps``          As above with B sweeping when A's completion
                                  write fails (``a_b``), or with B's write failing
                                  while A sweeps (``b_a``). The stopped job's Σ_y
                                  must be whole and equal to the model's.
``sample_ctx_error_next_*``       A's frame has the wrong length and B, on the same
                                  set in the other context, takes the frame behind
                                  it, so A's completion clears STREAM_ENABLE while
                                  B is in mid-frame (after 5, 25, 3 and 170 of B's
                                  beats in ``_last``, ``_mid_antenna``, ``_gap``
                                  and ``_slow_entry``, with the source holding B's
                                  frame in ``_held``, and the reported case at
                                  K = 256, L = 32 on the full build in ``_l32``).
                                  B must end with STREAM_ERROR and free its
                                  context, with CTRL = 1, ERROR.STREAM set and
                                  STATUS.BUSY and both CTX_STATUS words 0, and C
                                  must match the model after the stream is set
                                  again at a frame boundary.
``sample_ctx_stream_off_*``       A CTRL write of 1 (STREAM_ENABLE cleared) while A
                                  takes its frame and B waits for its own in the
                                  other context, at three beats of A's frame with
                                  the source held (``_held``) or sending
                                  (``_flowing``). Both must end with STREAM_ERROR,
                                  and C must match the model afterwards.
``sample_halt_clear_sweep``,      ``halt_clear_sweep`` and ``_other`` in the sample
``_other``                        top.
================================  ==================================================

``make random-long`` runs two longer streams of the same kind
(``random_long_sample_ctx_1`` and ``_2``, 80 jobs each). ``make fullsize``
runs ``fullsize_sample_two_contexts``, two default sample jobs (K = 2048,
L = 100, M = 196, six sweeps) on one set, queued together from reset. Its
target is 3,450,000 cycles from the first descriptor fetch to the second
completion's write response, with both jobs bit-exact and the set loaded
once.

Some cases are left out or weakened on purpose:

* In ``sample_ctx_random_a`` and ``_b`` a bus error is planted on one
  record write of the job only. The ``sample_ctx_random_faults`` streams
  plant the other kinds, and a halt there stops no other job.
* In the random streams a job with a frame of the wrong length runs alone,
  because its stream error clears STREAM_ENABLE for every later job. Only
  the two directed tests put such a frame beside a sweeping job.
* After an abort in the middle of a frame, smp_tready may drop for a few
  cycles before the rest of the frame is dropped, so the tests that abort a
  job in its frame do not fail on bubbles.

Formal proofs of the control units
----------------------------------

The control units are also proved with SymbiYosys at small sizes. Each proof
has a harness in ``dv/formal`` that instantiates the unit, drives its inputs
under assumptions that stand for the protocol of its neighbours, and keeps
the tracking state it needs. Every property proved here is also a concurrent
assertion in the unit's bound checker, so it is checked at full size in every
RTL simulation that holds the unit. All proofs below are unbounded, except
the covariance builder's bounded task named in its row: either k-induction with
smtbmc, whose harness then also asserts the invariants that make the
property inductive (depth 3 or 4 is the induction length, not a bound), or
abc pdr. An undecided proof counts as a failure. Cover tasks show that
the environments are not too tight: the job controller's reaches a job that
completes with OK (33 cycles from reset), in its own environment and in the
fair one of the completion bound, the two-context controller's two jobs at
once and a set wait (described below), and the builder's a fill of each of
the two contexts. The sequencer has no such task, because its first
record lies some 200 cycles from reset.

The environment of each harness is as follows. The sequencer gets any job
shape with K fixed, L from 2 to the build's lanes, any sweep limit from 1 and
any threshold, a scalar answer after any delay and a record accepted after
any delay, and a flush in any cycle. The job controller runs with the
register file behind it, driven by APB writes to the control, abort, error
and ring registers, with rings and queues of up to 3 entries. Software keeps
the ring tail inside the ring and frees only written queue entries. The DMA
returns the four descriptor beats and the completion's response after any
delay and may raise its error flag in any cycle. The units report the end
of a load only after its start. For the completion bound the environment
is also fair, with rings and queues of up to 4 entries: every wait of the
DMA, the units and the host ends by its N-th cycle (N = 2, 4 and 6, one
task each). These waits
are the descriptor request and each of its beats, both loads, the engine,
the result phase, the result writer's busy spell, the completion-queue
wait, and the completion write's request, data and response. The host
writes only legal queue sizes and enables the engine only once the queue
has one, and a flush drops a completion request whose data never came, as
the DMA does. The power controller's inputs are free, the
engine's in-flight flag among them, and its clock gates are replaced by a
model whose output is the enable, so that the proof sees each unit's enable.
The covariance builder gets one L for both contexts, 1 to 4 antennas of L
samples each, a front end that takes at most one beat a cycle for the frame
it opens and keeps that frame until its last beat, and the engine's report
of each pass's last write three cycles after the pass's last token, as the
engine's fixed pipeline gives it. A flush ends the window given to the
arbiter, because it removes either the context whose frame the window counts
or the one that was given it.

.. list-table::
   :header-rows: 1
   :widths: 36 16 22 14 12

   * - property
     - unit
     - size
     - engine
     - checker assertion
   * - Users are updated in the order (2i − 1)·j mod K, each exactly once a
       sweep, and the sweep's record follows the K-th update.
     - sequencer
     - K = 8 and 16, 16-lane build
     - smtbmc, induction
     - ``seq_user_order``, ``seq_user_once``, ``seq_sweep_whole``
   * - Without the waits for the scalar and the record, an update takes at
       most 2W + LOAD_GAP + SY_GAP cycles (W wordlines, 36 at W = 8 on the
       16-lane build, 149 at W = 64 on the full build), so a sweep ends
       within K times that plus K answers and one record.
     - sequencer
     - K = 8 and 16, 16-lane build; K = 16, full build
     - smtbmc, induction
     - ``seq_update_bound``
   * - The job ends after the first sweep that reaches the sweep limit or
       whose largest \|d\| is at or below the threshold, never later. The
       record carries that largest \|d\|, and the statistics give the sweep
       count and EARLY_EXIT only when the limit was not reached.
     - sequencer
     - K = 8 and 16, 16-lane build
     - smtbmc, induction
     - ``seq_stop_rule``, ``seq_sweep_limit``, ``seq_sweep_whole``
   * - Descriptors are fetched in ring order, each completion names the
       descriptor fetched, and the completion event follows the write's
       response.
     - job controller and register file
     - ring and queue of up to 3 entries, 16-lane build
     - smtbmc, induction
     - ``fetch_in_ring_order``, ``completion_pointer``,
       ``completion_unowed``, ``done_without_write``
   * - The queue tail moves once a completion, and a completion is written
       only into an entry the host has freed, at the tail's address.
     - job controller and register file
     - as above
     - smtbmc, induction
     - ``write_into_full_queue``, ``tail_moves_on_completion``,
       ``tail_passes_head``
   * - Only an abort naming the running job gives ABORTED, and a flush needs
       such an abort or an error.
     - job controller and register file
     - as above
     - abc pdr
     - ``abort_names_job``, ``flush_has_cause``
   * - STATUS.BUSY falls only after the completion write's response, or at a
       halt. An idle controller with a descriptor queued and the engine
       enabled is busy in the next cycle and requests the descriptor in the
       cycle after. The engine starts only after both loads of its job have
       ended.
     - job controller and register file
     - as above
     - abc pdr
     - ``busy_after_answer``, ``fetch_without_delay``,
       ``start_before_loads``
   * - Every fetched descriptor ends within 16N + 2 cycles of its request
       (66 at N = 4) in exactly one completion event, or in the halt that an
       error on its own completion write causes. A descriptor that has
       reached the ring head while the engine is enabled is requested within
       11N + 4 cycles (48 at N = 4).
     - job controller and register file
     - ring and queue of up to 4 entries, N = 2, 4 and 6, 16-lane build
     - smtbmc, induction
     - ``job_ends_in_bound``, ``completion_once``, ``halt_after_issue``,
       ``queued_head_bound``
   * - ERROR.HALT is set only while the context is halted and STATUS.HALTED
       reads 1, and a halt is released only in the cycle after a write that
       cleared a set ERROR.HALT (task ``halt``).
     - job controller and register file
     - as above
     - abc pdr
     - ``error_halt_while_halted``, ``release_after_clear``
       (``dmn_halt_checker``, bound to the core at both contexts)
   * - With two contexts, one context at a time owns the fetch unit and
       requests descriptors, in ring order, and no descriptor is granted or
       requested while a checked job waits for its set. A context requests
       its next descriptor only after its job has ended, a completion names
       the descriptor its context fetched, and at most one Σ_y fill runs.
       Two jobs that load or sweep at once share their signature set, and
       of two jobs that end in one cycle the older writes its completion
       first.
     - job controller with two contexts
     - ring of 4, queue of 2, 16-lane build
     - smtbmc, induction
     - ``one_fetch_at_a_time``, ``fetch_in_ring_order``,
       ``no_fetch_while_set_wait``, ``fetch_while_owed``,
       ``completion_pointer``, ``completion_unowed``, ``one_fill_at_a_time``,
       ``shared_set``, ``tie_goes_to_older``
   * - An abort naming a running job that has not failed flushes the context
       that holds it in the next cycle, with status ABORTED, in every phase
       up to its completion request and also in the set wait. A context is
       flushed only after such an abort, its own error or a halt, so the job
       in the other context is never touched, and only an abort naming the
       job gives ABORTED. The checker's copy of the first rule looks at the
       phases from the fetch to the result phase.
     - job controller with two contexts
     - as above
     - smtbmc, induction
     - ``abort_acts_on_named``, ``abort_names_job``, ``flush_has_cause``
   * - With two contexts, every fetched descriptor ends within 49N + 34
       cycles of its request (132 at N = 2, 328 at N = 6, 524 at N = 10) in
       exactly one completion event or in a halt. The count includes every
       wait for the other context.
     - job controller with two contexts
     - ring of 4, queue of 2, N = 2, 6 and 10, 16-lane build
     - smtbmc, induction
     - ``job_ends_with_other``, ``completion_once``, ``halt_after_issue``
   * - The set-change ring of review row C3 cannot hang: with A on set S1 and
       B and C on S2 queued from reset, B waits for A's context to drain, C
       is fetched only after B has left its set wait, and all three jobs
       complete within 3(49N + 38) + 8 cycles of reset (416 at N = 2).
     - job controller with two contexts
     - N = 2, 16-lane build
     - smtbmc, induction
     - ``job_ends_with_other``, ``no_fetch_while_set_wait`` (on every
       ``ctx_set_change_ring`` run)
   * - In every cycle with an event aimed at a unit, or with the unit busy,
       its enable is high, and in the first cycle after reset every enable
       is high. The engine counts as busy while its in-flight flag is high.
       With nothing queued and every unit idle, every enable is low in that
       same cycle, so a gate closes in the cycle after its last activity.
       The engine's enable is low in every cycle with no engine event, no
       work and the in-flight flag low, whatever the other units do. Without
       the builder gate the builder's clock never runs.
     - power controller
     - builder gate absent and present at two contexts, and present at one
       context (three tasks)
     - abc pdr
     - ``power_events_open_gates``, ``power_idle_closes_gates``,
       ``power_idle_closes_engine``, ``power_no_builder_gate``
   * - A RAM is quiet only while every unit driving its pins is stopped, the
       Σ_y triangle's while the engine, the source and the builder are, and
       never in test mode.
     - power controller
     - as above
     - abc pdr
     - ``power_quiet_units_stopped``
   * - Σ_y build and scale passes run only inside a fill, no build pass
       follows the scale pass, the one scale pass follows the M-th build
       write, the Σ⁻¹ flags are cleared inside the fill and outside a pass,
       and the fill ends only after the scale pass's last write.
     - covariance builder
     - 1 to 4 antennas, 16-lane build
     - abc pdr
     - ``token_order``, ``build_after_scale``, ``scale_after_builds``,
       ``done_after_scale``, ``flags_clear_in_fill``

The job controller with two contexts has a harness of its own
(``dmn_job_ctrl_contexts``), without the register file. The host appends to
a ring of four descriptors, frees written entries of a queue of two,
enables and disables the engine, clears a halt and writes ABORT with any
ring pointer in any cycle. Each descriptor is legal or not and names one of
two signature sets. The DMA answers as it does for one context, drops a
flushed context's descriptor beats and its completion request whose data
never came, and returns an error only to a context with a transfer
outstanding. The signature store is modelled on the RTL: a load start is
answered at once when the set is resident, starts a load when none runs,
and otherwise joins the load in progress. The load answers every context on
it, and when the loading context is flushed it starts again for a context
still on it. Each context's result writes and other reads come in busy
spells, and its fill, engine and result phase answer only after their start
and never after a flush. The fetch and abort tasks take these surroundings
free. The bound and ring tasks make them fair, each wait ending by its N-th
cycle: the descriptor request and each beat, a signature load (counted
afresh when it starts again), each context's fill, engine and result phase,
each busy spell, the queue wait, and the completion write's request, data
and response. Their cover task reaches two jobs at once, a job in the set
wait and a job completing with OK, and a second cover task does the same in
the free surroundings, where it also reaches an abort of a job in the set
wait.

The two-context bound rests on a ranking like the one-context bound, counted
backwards from the completion, with the same phase costs and four waits for
the other context added, each once. In its set wait a job waits for the
whole rest of the other job, which has passed its check, so that rest is at
most the count of a job entering phase 3. A job may join a load that the
loading job then drops, and the load starts again for it (at most 2N + 2
cycles). Its fill may wait for the other fill (N + 3), and its completion
request for one completion write of the other context (4N + 2). Every part
is a generous upper bound, and 49N + 34 has not been shown to be reached.
The ring task adds the descriptors not yet fetched to the ranking, each
counted as one job bound and four cycles, because a free context takes the
next descriptor as soon as no fetch, check or set wait holds it back.

The proofs found two faults in the controller, both fixed in the RTL. First,
a job that passed its check in the cycle in which the other job, which was
loading the same signature set, was aborted or failed, joined that load in
the cycle the store dropped it, and then waited in phase 3 for good. A job
whose partner fails in that cycle now takes the set wait, and loads the set
itself once the failed job has ended. Below N = 9 a load cannot outlast the
fetch and check of the next descriptor, and the bound task at N = 2 passed
on the faulty RTL. The task at N = 10 fails its induction on it, and a
bounded run of the same harness reaches the hang from reset in 21 cycles.
Second, a write
of ERROR.HALT while one context had halted from idle and the other was still
draining its failed completion write released the first context, which took
the next descriptor. The draining context then halted alone, the engine
raised no halt and fetched nothing more until ERROR.HALT was written again. A
halt clear now acts only once both contexts have halted. The fetch and
abort tasks fail their induction on the second fault, and a bounded run of
the bound harness at N = 10 reaches it from reset in 15 cycles.

The top-level tests ``ctx_set_race_abort``, ``ctx_set_race_error``,
``ctx_early_clear_job0`` and ``ctx_early_clear_job1``, with their
``sample_`` versions in the sample top, reach both faults in simulation. All
eight fail on a copy of the RTL with the fix taken out (the set race in
the one run whose failure falls three or four cycles after the second job's
last descriptor beat, where that job stays in phase 3), and all eight pass
with it.

The completion bound adds the longest stay in each phase along the worst
path. With every wait at N cycles, the fetch takes N cycles for the request
and 4N for the beats, the check 2, the loads N + 1, and the sweeps, the
result phase and the drain N each, 9N + 3 in all. An abort in the last
cycle of an N − 1 cycle queue wait then costs a flush of N, a second queue
wait of N, N each for the completion request and data, and, when a bus
error arrives in the cycle the data is taken, 2N more for that write's
response and the drain before the halt, 7N − 1 in all. For N = 4 that is
66 cycles. The queue wait is bounded by what is left of the job ahead once its fetch
has ended (11N + 2) and the two cycles from idle to the next request. A
descriptor further back waits for each job ahead of it in turn. That
sum is derived from the two bounds and is not proved by itself. Neither
bound has been shown to be reached, so either may be loose.

The induction rests on a ranking. For every phase the harness computes the
most cycles that can still pass before the descriptor ends, from the phase,
the waits already run, the beats still owed and whether the job has failed
and the queue has room. This count falls by at least one in every cycle, and
the age of the descriptor plus the count never passes 16N + 2, so the
property holds at an induction length of 4. A descriptor ends in exactly
one completion, because the count reaches zero only at its completion event
or its halt, and a completion event with no descriptor owed fails the
proof.

The simulation copy of the bound runs in ``dmn_job_bound_checker``, bound
into the core and clocked by the free clock, because the job controller's
own clock stops while it is idle. It takes N as the longest wait of the
environment seen since the job's request, so every test checks the same
formula against its own DMA, units and host.

With two contexts the checker follows each context's job on its own, with
the waits of its own units and transfers. The engine, the result writer and
the DMA serve both contexts, so the other job's share of them shows up in
this job's engine, result and transfer waits and therefore in N. Three waits
last as long as the other job rather than as one wait of the environment:
the set wait in phase 10, the wait for the other context's Σ_y fill to end,
and the wait while the other context's completion entry is written. The
cycles of these three are left out of the job's age and of the queue wait
of the descriptor at the ring head. So a job's own path still ends within
16N + 2 cycles, and a queued descriptor still waits at most 11N + 4 cycles
for a free context. These two per-context bounds are checked in simulation
only. What the two-context proofs cover is the whole life of a job, every
wait for the other context included, which the checker counts against
49N + 34 (``job_ends_with_other``). There N is the longest wait of either
context since the job's request, because a set wait lasts as long as the
other job's waits.

As a deliberate test bug, we ran by hand a copy of the job controller that
returns to idle after the flush of an aborted job and writes no completion.
The bound task fails on it, with its induction step refuted in 41 s, and a
bounded run of the same harness finds in 70 s a trace of 18 cycles that
ends idle with the aborted descriptor owed and no completion. A search with
abc pdr on the bound assertions alone, with the descriptor register cut
free, took about 20 minutes on a loaded machine to find a trace of 82
cycles in which the aborted descriptor passes 66 cycles without a
completion while the next one runs. In simulation ``abort_mid_sweep``
stops on ``job_ends_in_bound``, with the job open for 11,332 cycles and a
longest wait of 708 on the simulator of record, and 11,347 and 709 under
Verilator.

Ownership of Σ_y in the sample variant is proved in two local parts: the
builder proof above (the source writes Σ_y only inside its fill and ends the
fill after its last write) and the job controller's ``start_before_loads``
(the sequencer, whose Σ_y passes are the only engine reads of Σ_y, starts
only after the fill has ended). That the engine reads Σ_y through no other
path, and that no Σ⁻¹ wordline is read while a write to it is pending, are
not proved. The second is checked in simulation by the engine checker's
write-pending check on every test.

The proofs assume the neighbours' protocols stated above, and the
sequencer's are proved with its gaps as the engine sets them (11, 5 and 9
cycles on the 16-lane build, 11, 6 and 10 on the full build). The power
controller proof takes the engine's in-flight flag as given. That the flag
is high while any engine stage holds a token is checked only in simulation,
by the engine gate checker on every test, and the 14 cycles from a pass's
last source token to the engine's gate closed are measured by
``sample_gate_fill_l128``.

Formal proof of context isolation
---------------------------------

The task ``dmn_engine_isolation`` proves that the two contexts of the
detection datapath never write or read each other's storage. Its harness
holds the whole ``dmn_engine`` with two contexts: both sequencers and scalar
elements, the pass arbiter, the Σ⁻¹ and Σ_y triangles, the row broadcast,
the MAC array with its columns and the adder tree. LANES is a package constant, and
the 16-lane build is the smallest the RTL can be built at, so the proof
runs on that build. K and L are whatever the free job parameters say.
Isolation is a matter of control, so the arithmetic is cut: the adders,
multipliers, the divider, the tree's sums and both RAM arrays are replaced
by free values, and the memories are seen only at their ports. Only the low
bit of each part of a column register is watched. Every value written is
free, so any write can change that bit, and a read of the wrong context's
register shows in that bit too.

The harness keeps a shadow of the delay line, one valid bit, context and
mode per stage. A token enters with the context of the sequencer that
issued it, whatever its own context field says, or with the context that a
source token names. The shadow drops a flushed context's tokens as it moves
them, as the delay line does. Every write to a context's storage must then
be made by a token of that context at the stage that writes, and every read
must serve a token of that context at the stage that reads:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - property
     - harness assertion
     - simulation assertion
   * - Each stage of the delay line, and of the adder tree's own line from
       the term stage to the row sums, holds the shadow's token, context and
       mode.
     - ``line_matches_shadow``, ``tree_matches_shadow``
     - ``line_follows_shadow``, ``tree_follows_shadow``
   * - The Σ⁻¹ write port is used by a fused or build token at the term
       stage, and the top address bit is that token's context.
     - ``si_write_own_context``
     - ``si_write_own_context``
   * - A context's Σ⁻¹ written flags are set only by its own write, and not
       in a clear.
     - ``flag_set_own_context``
     - ``flag_set_own_context``
   * - A context's Σ_y set is written only by the loader for that context or
       by a scale token of that context at the term stage.
     - ``sy_write_own_context``
     - ``sy_write_own_context``
   * - A scalar element takes c and q only from the c and Σ_y tokens of its
       own context at the row-sum stage.
     - ``scalar_c_own_context``, ``scalar_q_own_context``
     - ``scalar_c_own_context``, ``scalar_q_own_context``
   * - A context's γ̂ store is written only with a result of that context's
       own scalar element, from the cycle before.
     - ``gamma_write_own_result``
     - ``gamma_write_own_result``
   * - The chip a, b, mirror accumulator and row sum of every column and
       context change only for a token of that context at the chips,
       row-sum, accumulator and row-sum stage.
     - ``code_own_context``, ``b_own_context``, ``acc_own_context``,
       ``rowsum_own_context``
     - the column checker's assertions of the same names, against the token
       of their stage, with ``line_follows_shadow`` and
       ``tree_follows_shadow``
   * - A Σ⁻¹ read is made for a scale token at the Σ_y read stage or for a
       fused or build token at the Σ⁻¹ read stage. Its top address bit and
       the written flag it looks up are that token's context's, and the
       output stage holds that token one cycle later.
     - ``si_read_own_context``, ``si_output_own_context``
     - ``si_read_own_context``, ``si_output_own_context``, and the
       triangle checker's ``read_own_triangle``
   * - A context's Σ_y triangle is read only for a Σ_y token of that context,
       and a lane present in a Σ_y token takes its word from that context's
       triangle.
     - ``sy_read_own_context``, ``sy_lane_own_context``
     - ``own_sy_read``, ``sy_lane_own_context`` (whole words)
   * - The signature row of a final token is that of its own context's
       user: the current user for the first token (the number that also
       goes with the γ̂ read), the next user otherwise.
     - ``sig_user_own_context``
     - ``sig_user_own_context``
   * - The column registers read for a token are those of its context: b
       and chips of the row broadcast at issue, b of the q select one stage
       before the row sums, each lane's own and partner b at the operand
       stage and its own b at the combine stage, the tree's chips at the term
       stage, and each column's accumulator at the accumulator stage and both
       sums at the row-sum stage.
     - ``row_select_own_context``, ``q_select_own_context``,
       ``operand_b_own_context``, ``combine_b_own_context``,
       ``tree_code_own_context``, ``acc_read_own_context``,
       ``sum_read_own_context``
     - the engine checker's ``row_select_own_context``,
       ``q_select_own_context`` and ``tree_code_own_context``, the lane
       checker's ``operand_b_own_context`` and ``combine_b_own_context`` and
       the column checker's ``acc_read_own_context`` and
       ``sum_read_own_context`` (whole words, against the token of their
       stage)

The γ̂ stores need no read property of their own. Each context has its own
read port, wired to its own sequencer, whose γ̂ goes only to its own scalar
element, and that element takes c only from its own context's tokens
(``scalar_c_own_context``). The one shared step is the choice of the
signature row for the user whose γ̂ was read, which ``sig_user_own_context``
covers.

The environment is free, except for two rules of the tops. A free constant
picks the variant, so that the Σ_y writes come either from the loader or
from build and scale tokens of the source, never from both. A source token
is a build or scale token, and it never meets a sequencer token, as the
builder's window to the arbiter promises. Each context's job parameters,
start, flush, quiet inputs, γ̂ and signature read data and record ready are
free in every cycle.

The proof is a k-induction of depth 3 with smtbmc and yices and is
unbounded. With the reads it takes 60 to 75 s on a loaded machine. The
delay-line properties are the invariants the induction needs, so the harness
asserts no others.

The task's ``cover`` run shows that none of these properties holds for want
of an example. For each context it reaches a write to its Σ⁻¹ half, to its
Σ_y set by the loader and by a scale token, to its γ̂ store, and to the chip,
b, accumulator and row sum of column 0, and the Σ⁻¹ and Σ_y reads, the row
broadcast's select, the q select and the signature read. The deepest are the
γ̂ write (34 cycles from reset) and the q select (35). The run keeps the
witness of every trace but writes no VCD, because the VCDs took half of its
time. It takes seven to eight minutes on a loaded machine.

As deliberate test bugs, we broke each checked condition in turn in a
scratch copy of the harness (the other context put in place of the writing
one) and ran the copy as a bounded check with abc bmc3. The RTL was not
changed. Every copy fails on its own property:

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - condition broken in the copy
     - property that fails
     - cycles from reset
   * - a sequencer's token enters the shadow with the other context
     - ``line_matches_shadow``
     - 4
   * - the tree's token compared with the other context
     - ``tree_matches_shadow``
     - 13
   * - Σ⁻¹ address bit compared with the other context
     - ``si_write_own_context``
     - 11
   * - Σ_y scale write expected from the other context
     - ``sy_write_own_context``
     - 11
   * - written flag expected from the other context's write
     - ``flag_set_own_context``
     - 12
   * - chips expected from the other context's token
     - ``code_own_context``
     - 14
   * - mirror accumulator expected from the other context's token
     - ``acc_own_context``
     - 25
   * - row sum expected from the other context's token
     - ``rowsum_own_context``
     - 27
   * - b expected from the other context's token
     - ``b_own_context``
     - 28
   * - c expected from the other context's token
     - ``scalar_c_own_context``
     - 32
   * - γ̂ write expected after the other context's result
     - ``gamma_write_own_result``
     - 35
   * - q expected from the other context's token
     - ``scalar_q_own_context``
     - 36
   * - Σ⁻¹ read address bit compared with the other context
     - ``si_read_own_context``
     - 3

Each copy took one to five minutes. The same break of the row broadcast's
select, of the row-sum read and of the Σ_y lane select holds for 20 cycles.
The two contexts' registers can differ only after the first column writes,
which the cover run finds 24 to 27 cycles from reset, and deeper runs of
those copies were not made.

We broke the simulation copy in the same way in a scratch copy of the
testbench (the Σ⁻¹ write and the c input expected from the other context),
and ``ctx_pair_k64_l16`` failed on both assertions. With the checker as
committed, ``ctx_pair_k64_l16``, ``ctx_pair_k64_l16_one_context``,
``ctx_out_of_order``, ``ctx_abort_sweep_job0``,
``ctx_abort_sweep_cycles_job0``, ``ctx_bus_error_sigma_y_job1``,
``sample_ctx_second_frame_l16``, ``sample_ctx_abort_a_b_fills``,
``sample_ctx_abort_b_a_sweeps`` and ``sample_ctx_random_a`` pass, and under
Verilator ``corner_rejected`` and ``abort_mid_sweep`` pass with the new
checkers built in. With the read assertions added the same ten tests pass,
and so does ``corner_rejected`` under Verilator. ``abort_mid_sweep`` under
Verilator now stops on the job controller checker's ``abort_acts_on_named``
for context 1, without the read assertions as well, while the simulator
passes it. The read assertions were not broken in a copy of the testbench.

The simulation copy runs in ``dmn_engine_context_checker``, which is bound
into every engine and keeps the same shadow, and in the lane and column
checkers. It compares whole words where the proof watches a low bit. The
values written are not checked here.

Formal proof of the list scan
-----------------------------

``dmn_list_scan`` is proved in ``dmn_list_scan.sby`` at K = 16 signatures,
two contexts and a list FIFO of 4 entries (32 in ``control_depth32``, the
result writer's depth). The harness plays the result writer. A context
raises its list with ``results_start``, the scan takes it when free, and
``scan_ctx`` and the parameters change in the cycle after the start, so the
scan sees stale ones in the start cycle, as in the writer. A flush comes
only while a list runs. Each context's S, decision threshold and capacity
(0 to K/S users) are free and hold while its list is raised or scanned, so
S can differ between the contexts and from one scan to the next. The γ̂ word
in the cycle after each read is free. The FIFO model pops at will, drains
unseen after a flush and gives ``list_fifo_count`` and ``scan_hold``.

The expected values come from ``dmn_list_scan_expect``, which the proof and
the simulation checker share. It folds each word into the user in hand by
the rule of the interface chapter and decides the user in the cycle after
its last word, the scan's entry stage, two cycles after the last read. The
properties are these:

- Reads go in ascending signature order from 0, each once, never in the
  start cycle or after a flush, and ``scan_busy`` stays high while a read or
  a decision is left.
- An entry is pushed exactly when a user above the threshold is decided
  with fewer users than the capacity listed before it, never in or after the
  cycle of a flush, never into a full FIFO or while it drains, and in
  ascending user order. The next scan, of either context, pushes exactly its
  own users.
- The entry holds the user, the data value (lowest index on a tie), the
  count, the largest and the second largest γ̂, and zero elsewhere, with the
  data value and count zero at S = 1.
- While a context is scanned its active count, list count and
  LIST_OVERFLOW follow the users decided so far. After a whole scan they
  equal the users above the threshold, the lesser of that and the capacity,
  and more users than the capacity, until the context raises its next list,
  also while the other context scans.

=================  ==========================================  ===============================  ==========
task               properties                                  engine and depth                 CPU time
=================  ==========================================  ===============================  ==========
control            reads, pushes, their order, FIFO room and   abc pdr, unbounded               275 s
                   counts, at any S
control_depth32    the same with a FIFO of 32 entries          abc pdr, unbounded               217 s
entry_s1,          the entry's fields at S = 1 and 2           abc pdr, unbounded               4 and 14 s
entry_s2
entry_s4,          the entry's fields at S = 4 and 8, with a   smtbmc yices, k-induction of     17 and 127 s
entry_s8           pop at least every other cycle while the    depth 24
                   FIFO holds entries
entry_bounded      the entry's fields at any S                 abc bmc3, 30 cycles from reset   188 s
cover              reach of the proofs                         smtbmc yices, 48 cycles          23 s
=================  ==========================================  ===============================  ==========

The times are process times from ``dv/formal/run.py``, the runner of
``make formal``, run with ``--only dmn_list_scan`` and two tasks side by
side on a loaded machine. The entry tasks assume the properties of
``control`` in every cycle, which that task proves. At S = 4 and 8 the proof
of the entry needs the largest, the second largest and the index of the user
in hand as invariants. abc pdr proved the entry at S = 4 but the second
largest in 48 and 136 s in two runs, and had no answer after 19 minutes in a
third, after a change that touched only comments and the harness's cover
code. The second largest alone had no answer at S = 4 or 8 after 10 minutes.
A k-induction needs every word of the user in its window instead, so those
two tasks bound the FIFO's wait for a pop to two cycles, and a scan stalled
longer on a full FIFO is covered only by ``entry_bounded``. Its 30 cycles
hold a whole scan at S = 8 and the start of the next. The cover task
reaches, for each S, a whole scan cut at its capacity, a scan flushed after
a push followed by a whole scan of the other context, a FIFO full in the
middle of a scan, a pushed tie with a count of two, and the counts of whole
scans in both contexts at different S. That a scan ends at all is not
proved, and a FIFO that never pops holds it forever.

As deliberate test bugs we changed the scan's outputs in a scratch copy of
the harness (the second largest replaced by the largest at a count of two,
the data value's low bit flipped at S = 4, the push of user 3 dropped, and
an active count of 5 in context 1 shown as 6), and a bounded check of each
copy failed within 11 cycles of reset. In a scratch copy of
``dmn_list_scan_expect`` that keeps the old second largest when a word beats
the largest, the ``result_writer`` unit bench and ``sigs_tie`` failed on
``proof_entry_exact``.

The simulation copy is ``dmn_list_scan_proof_checker``, bound to every
``dmn_list_scan``, with the same account and a concurrent assertion for
each property. The top-level runner builds every checker in
``dv/checkers``, so it runs in every top-level test. The unit bench's file list
(``dv/unit/tb_result_writer.f``) names both files, so the
``result_writer`` unit run holds the checker too and passes its 29 tests.
With the expected data bit at S = 4 flipped in a scratch copy of
``dmn_list_scan_expect``, that run failed on ``proof_entry_exact``. ``sigs_ctx_s1_s8``,
``sigs_ctx_s8_s1_k256``, ``sigs_tie``, ``sigs_capacity_s4``,
``sigs_scan_abort``, ``sigs_ctx_s1_s8_one_context``, ``perf_update_l100``
(full build), ``sample_sigs_ctx_s1_s8``, ``sample_sigs_capacity_s4`` and
``sample_sigs_scan_abort`` pass with the checker in.

Cell-free combining
-------------------

The cell-free tests reuse the job, bus-error, abort-phase and stream test
modes with jobs from the generators' cell-free options (``--aps``,
cluster sizes, ``--empty-users``, weights, β above 1.0 and per-AP record
overrides in ``gen_job.py``, and ``--job cellfree:...`` and
``--random-aps`` in ``gen_stream.py``). Every job's completion, list and
records are compared with the bit-accurate model, which runs one bank per
access point and the combined step of the datapath chapter. The generators
stop unless a job of one access point with ω = β = 1.0 gives the ordinary
model's results and trace.

=============================  ==================================================
group                          tests
=============================  ==================================================
bit-exact, covariance top      ``cellfree_bitexact_b1`` to ``_b4`` (clusters of
                               one to four access points, β above 1.0 read as
                               1.0), ``cellfree_sigs_s4_b2``,
                               ``cellfree_identity_b1`` (the ordinary job and its
                               one-AP twin, equal to each other and the model)
empty clusters (row E1)        ``cellfree_empty_after_job``,
                               ``cellfree_empty_random_init``
two jobs at once               ``cellfree_pair_b2``, ``cellfree_beside_ordinary``,
                               ``cellfree_beside_ordinary_b``
bank waits                     ``cellfree_wait_behind_b4``,
                               ``cellfree_wait_b3_behind_b2``,
                               ``cellfree_wait_bank_and_set`` (phase 11 seen,
                               RING_HEAD held during the wait, completions in
                               end order)
errors and aborts              ``cellfree_param_errors_a``, ``_b``,
                               ``cellfree_param_one_context``,
                               ``cellfree_bus_error_ap_table``, ``_beta``,
                               ``_ap3_sigma_y``, ``cellfree_abort_sweep``,
                               ``cellfree_abort_scan``, ``cellfree_reset_mid_job``,
                               ``cellfree_ctx_stream_a``, ``_b``
faults beside a running job    ``cellfree_ctx_bus_error_ap_table``, ``_beta``,
                               ``_ap3_sigma_y`` (the job beside fetched before
                               the error and completed after it),
                               ``cellfree_ctx_abort_pending``,
                               ``cellfree_ctx_abort_scan``
cycles and accesses (full)     ``cellfree_perf_c1``, ``_c2``, ``_c4``,
                               ``_c1_weighted`` (ω below 1.0),
                               ``cellfree_perf_access_l128``
sample top (rows E2 and E3)    ``sample_cellfree_*``: one to four frames, the
                               one-AP twin, a bank wait with the frame offered
                               early, bus and parameter errors, an abort in the
                               third frame, tlast faults, two jobs at once, a
                               job beside an ordinary one, a bank and set wait,
                               aborts at the pending point and in the scan, and
                               random two-context streams, each with a B = 1
                               line where the case allows one
stream disabled (sample top)   ``sample_cellfree_clear_between_frames`` (a CTRL
                               write clears STREAM_ENABLE after frame 0 of a
                               two-AP job, with the source paused),
                               ``sample_cellfree_clear_in_frame1`` (100 beats
                               into frame 1 of a two-AP job sending and a
                               three-AP job paused): the job must end with
                               STREAM_ERROR and release its banks, and a B = 4
                               job and an ordinary job must then match the
                               model
=============================  ==================================================

The abort tests ``cellfree_abort_sweep``, ``cellfree_ctx_abort_pending`` and
``sample_cellfree_abort_pending*`` take their abort point from the model.
The generators list the γ̂ writes n from sweep 2 on after which every bank
of the job holds a pending update and still does after write n + 1
(``pending_all`` in the job summary). The testbench counts the γ̂ writes of
the job's context, writes the abort at the first such n, and fails unless
the abort acted before write n + 1. The next B = 4 job then uses every bank
and must be bit-exact, which it is not if a dropped correction survives.

Completions may leave the ring order when a job that starts after a bank
wait is shorter than the one that waited, so the bank-wait tests check the
ring order on the fetches: RING_HEAD stays at the waiting job while it
waits (phase 11).

The engine's bound checkers follow the cluster: the fused passes of one
update come back to back before their c tokens and Σ_y passes, each bank of
the cluster has every wordline read once and written once exactly when its
pending update is active, a bank's pending update is applied once by its
next fused pass, banks outside the cluster are untouched, and an empty
cluster's only trace is a zero γ̂ write in sweep 1. The job controller's
checker holds that no bank is held by both contexts and that banks are
held from the load to the job's end. The unit runs ``scalar_small`` and
``scalar_full`` add about 1,600 cluster updates a build, ``job_ctrl_cell_free``
covers every AP-word and record error and each bank wait, ``cov_loader``
the loader and β store, ``stream_16`` the counted frame entries, and
``tb_sequencer`` the pass order with a stand-in scalar. The sequencer's
checker also holds every context's first fused wordline at least
``LOAD_GAP`` cycles after its chip load, and the power controller's checker
holds the Σ_y RAM of every bank that no job holds in quiet mode. Both rules
were added when the mutant draw on the cell-free lines left M133 (the load
wait skipped) and M129 (a released bank's RAM woken with its context) alive,
and both mutants are now killed.

Line and branch coverage
------------------------

``make coverage`` runs a selection of the same tests and unit runs under
Verilator and measures line and branch coverage of the RTL, for each top.
Each image is built once with ``--coverage-line --coverage-user``, the runs
go side by side on every core, and their data is merged per top with
``verilator_coverage``. The script ``dv/coverage.py`` then prints a line per
file and a total per top, and lists the cover points. The selection is
``dv/tests/coverage.txt``.

What is counted:

- The files of the top's file list under ``rtl/``, without the macro models
  in ``rtl/macros/``. The testbench, the bus models and the checkers are
  built without line points (``dv/coverage.vlt``).
- A line is a source line of a procedural block. Continuous assignments
  have no line points in Verilator, so they are not counted. A branch is one
  arm of an ``if``, an ``else if`` chain or a ``case``, or one side of
  ``?:``.
- A line or branch is hit when any instance of its module hits it in any run
  of the top. A unit run counts for every top whose file list holds all of
  its RTL files, so ``tb_stream`` counts for the sample top only and the
  other unit testbenches count for both.

The target is 90% of the lines and 90% of the branches of each top.
``make coverage`` fails below it in either top, and also on a failed or
crashed run, a missing data file or report section, a line of the data it
cannot parse, and an exclusion that no longer matches its source line.
Lines and branches left unhit are written to
``build/coverage/<top>.missed.txt``.

The selection was made by measurement. We ran 43 covariance tests, 21
sample tests, the 14 small-build unit runs and the two DMA unit runs with
coverage, then kept the runs that add the most lines and branches per
second of run time until no run added any. Three runs were added after that measurement:
``reset_completion`` and ``abort_after_issue``, which time out under
Verilator before a testbench fix and pass after it, and
``sample_completion_error``, which takes the sample top's job controller
through its halt paths. The runs named in the cover-point tables below
were added last, so that every cover point is hit. For the points of the
two job contexts we counted every point in each small-build two-context
test of both lists on the simulator of record, with a probe that printed
the counts at the end of the run, and added the runs that hit the most
points per second until every point was hit in both tops. These runs are not taken
under coverage:

- The idle tests, because their toggle count reads a VCD with arrays, which
  the Verilator build does not write.
- Every full-build test and every full-build unit run other than the DMA's,
  whose RTL does not depend on the build. The small build reaches the
  target, and these were not tried under coverage.
- ``sample_random_failures``, which failed when the selection was made,
  because of a testbench fault since mended. It has not been run under
  coverage since.
- The random job streams, except ``ctx_stream_c`` and
  ``sample_ctx_random_b``, which are in the plan for the points of the two
  job contexts. ``random_stream_b`` took 14 minutes under Verilator and hit
  no line or branch that the selection misses, and the other streams were
  not run under coverage.

Only the small build is measured, so an arm that only the 128-lane build
takes is counted as missed. ``dmn_sum_tree`` stays at 16 of 18 branches for
this reason. The ``else`` of ``stage == 1`` is taken only in the second
compression stage, which the 16-lane build does not have. The false side of
``count > 1`` is taken in neither build, because no group of either build
holds a single vector.

The arms of ``dmn_sequencer`` that wait for a grant of the pass arbiter (a
chip load held in ``SEQ_START``, a fused pass held at its first wordline, and
the next user's fused pass held after a result) are taken only while the
other context holds the arbiter, so one job at a time leaves them missed.
``ctx_abort_cq_wait_job2`` and the other two-context runs take them. One
arm is reachable and stays missed in the covariance top: the wait in
``SEQ_SWEEP_END`` for the previous sweep's record to be taken. That record
was offered a whole sweep earlier, and the result writer queues four records
and takes one a cycle, so the arm needs the writer held on the AXI write
channel for a whole sweep. No test does that. The sequencer then stands at
69 of 70 branches in that top, with the default arm of its state case
waived.

Exclusions are listed in ``dv/coverage_waivers.txt``, one row each with its
reason. Each row names its lines and the text that must still stand on the
first of them, so a row fails once the code moves. The rows we have are the
constant functions that size the RAM tiling and the adder trees, which run
only at elaboration, the case items of ``rotate_negate`` in
``dmn_adder_tree``, and the default arm of the state case in
``dmn_sequencer``, which no state reaches because the register is reset to
an enumerated state and only ever set to one. Verilator 5.052 emits no
counter increment for an arm of a function that ends in ``return``, so that
arm reads zero however often it runs. The same loss hits the wrap arm of ``next_ptr`` in ``dmn_fifo``,
which we leave counted as missed.

Cover points are the ``cover property`` statements and covergroup bins of
the bound checkers. A cover point exists in every instance of its checker,
and we count it as hit when the sum of its hits over those instances,
within one top, is not zero. The unit runs counted for a top take part in
that sum. ``make coverage`` prints every point with its count and fails on
any point with no hit.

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
``sample_random_failures``, which failed at the time, was not run under
Verilator for these counts. The four ``idle_after_*_sample`` tests ran, but
fail there, because the idle toggle count needs the simulator of record, so
they are not named here. Every test named also passes on the simulator of record.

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
``cover_running_disabled``         (not in this top)                 sample_ctx_error_next_last
``cover_between_frames_disabled``  (not in this top)                 sample_cellfree_clear_between_frames
``cover_clear_before_bit``         halt_clear_sweep                  sample_halt_clear_sweep
``cover_release``                  completion_error                  sample_completion_error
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
``cover_gate_builder_open``        (not in this top)                 gate_wake_sample
``cover_gate_builder_close``       (not in this top)                 gate_wake_sample
=================================  ================================  ================================================

Two job contexts (``dmn_context_cover``). This checker is bound to both
tops and left out of a build with one context. It reads the phase of both
context banks, the token that enters the datapath in each cycle, the pass
arbiter's requests and grants, the completion writer, the signature store
and, in the sample top, the frame-owner queue. A phase point counts cycles
in which the two banks show that pair of phases, in either order. A pass
point counts cycles in which a pass of one kind and context has ended in
the cycle before and the first token of the next pass issues. A fused pass
ends with its finalize token, and the c token and the chip load are passes
of one token. The other points count these cycles:

- ``cover_abort<c>_other_sweeps``: context c takes an abort while the other
  context is in phase 4.
- ``cover_bus_error<c>``: an error response fails the job of context c.
- ``cover_set_wait<c>``: context c holds a job in phase 10.
- ``cover_join_load<c>``: context c starts a job on the set that the other
  context is still loading.
- ``cover_out_of_order<c>``: context c issues its completion while the other
  context still holds the older job.
- ``cover_completions_ready_together``: both contexts wait to write their
  entries, and ``cover_cq_full_both_finished`` the same with the completion
  queue full.
- ``cover_build_defers<c>`` (sample top): context c asks for a pass, no
  sweep pass issues or is granted, and the builder's window is open, so the
  request waits only for a build or scale pass of the other context.
- ``cover_owner_push_context0``, ``_context1`` and ``_drop`` (sample top):
  a frame-owner entry pushed for each context, and a drop pushed.
  ``cover_owner_drops_ahead`` counts cycles with dropped frames queued in
  front of an owner, ``cover_owner_tail_drop`` with drops behind the last
  owner, and ``cover_owner_drop_run`` with two or more drops in one entry.

====================================  ================================  ================================
point                                 covariance top                    sample top
====================================  ================================  ================================
``cover_phases_fetch_load``           ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_phases_fetch_sweep``          ctx_abort_cq_wait_job2            sample_ctx_random_b
``cover_phases_fetch_complete``       ctx_bus_error_descriptor_job0     sample_ctx_random_b
``cover_phases_check_load``           ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_phases_check_sweep``          ctx_abort_cq_wait_job2            sample_ctx_random_b
``cover_phases_load_load``            ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_load_sweep``           ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_load_drain``           ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_phases_load_complete``        ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_phases_load_set_wait``        ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_phases_sweep_sweep``          ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_sweep_results``        ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_sweep_drain``          ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_sweep_complete``       ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_phases_sweep_cq_wait``        ctx_abort_cq_wait_job2            sample_ctx_random_b
``cover_phases_sweep_set_wait``       ctx_abort_set_wait_job1           sample_ctx_random_b
``cover_phases_results_complete``     ctx_end_order                     sample_ctx_two_from_reset
``cover_phases_results_cq_wait``      ctx_cq_full_both                  sample_ctx_random_b
``cover_phases_results_set_wait``     ctx_abort_set_wait_job1           sample_ctx_random_b
``cover_phases_drain_cq_wait``        ctx_cq_full_both                  sample_ctx_random_b
``cover_phases_drain_set_wait``       ctx_abort_set_wait_job1           sample_ctx_random_b
``cover_phases_complete_complete``    ctx_cq_full_both                  sample_ctx_random_b
``cover_phases_complete_halted``      completion_error                  sample_completion_error
``cover_phases_complete_set_wait``    ctx_abort_set_wait_job1           sample_ctx_random_b
``cover_phases_cq_wait_cq_wait``      ctx_cq_full_both                  sample_ctx_random_b
``cover_phases_cq_wait_set_wait``     ctx_stream_c                      sample_ctx_random_b
``cover_phases_halted_halted``        completion_error                  sample_completion_error
``cover_fused0_then_fused1``          ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_fused1_then_fused0``          ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_fused0_then_c1``              ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_fused1_then_c0``              ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_fused0_then_sy1``             ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_fused1_then_sy0``             ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_c0_then_fused1``              ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_c1_then_fused0``              ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_c0_then_sy0``                 ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_c1_then_sy1``                 ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_sy0_then_fused1``             ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_sy1_then_fused0``             ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_sy0_then_c1``                 ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_sy1_then_c0``                 ctx_abort_cq_wait_job2            sample_ctx_abort_set_wait
``cover_abort0_other_sweeps``         ctx_abort_cq_wait_job2            sample_ctx_abort_a_b_sweeps
``cover_abort1_other_sweeps``         ctx_abort_cq_wait_job1            sample_ctx_random_b
``cover_bus_error0``                  ctx_bus_error_descriptor_job0     sample_ctx_bus_a_b_fills
``cover_bus_error1``                  ctx_bus_error_record_job1         sample_ctx_bus_a_b_fills_lead
``cover_set_wait0``                   ctx_abort_set_wait_job2           sample_ctx_random_b
``cover_set_wait1``                   ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_join_load0``                  ctx_abort_signatures_job1         sample_ctx_random_b
``cover_join_load1``                  ctx_abort_cq_wait_job2            sample_ctx_random_b
``cover_out_of_order0``               ctx_abort_cq_wait_job2            sample_ctx_random_b
``cover_out_of_order1``               ctx_abort_set_wait_job1           sample_ctx_abort_set_wait
``cover_completions_ready_together``  ctx_cq_full_both                  sample_ctx_random_b
``cover_cq_full_both_finished``       ctx_cq_full_both                  sample_ctx_random_b
``cover_build_defers0``               (not in this top)                 sample_ctx_abort_set_wait
``cover_build_defers1``               (not in this top)                 sample_ctx_random_b
``cover_owner_push_drop``             (not in this top)                 sample_ctx_random_b
``cover_owner_push_context0``         (not in this top)                 sample_completion_error
``cover_owner_push_context1``         (not in this top)                 sample_ctx_abort_set_wait
``cover_owner_drops_ahead``           (not in this top)                 sample_ctx_abort_set_wait
``cover_owner_drop_run``              (not in this top)                 sample_ctx_param_abort_first
``cover_owner_tail_drop``             (not in this top)                 sample_ctx_abort_set_wait
====================================  ================================  ================================

Of the 55 pairs of phases 1 to 10, these cannot be shown together:

- Fetch and fetch, fetch and check, check and check. One descriptor is
  fetched and checked at a time, and a context owns the fetch unit from its
  fetch request to its decision.
- Set wait with fetch, check or set wait. No descriptor is fetched while a
  job waits in phase 10, and a job enters phase 10 only after its own check,
  when the other context holds a job past its check.
- Halted with any phase but halted and complete. A completion-write error
  moves the other context to its halt flush (which shows 7) or, from idle,
  straight to phase 9 in the same cycle, so once a bank shows 9 the other
  shows 7 or 9.

These pairs can occur but no run of ``make coverage`` reaches them in both
tops, so they have no point:

- Reached in the covariance top only: fetch and drain, check and drain,
  check and complete, check and results, check and cq_wait, fetch and
  results, fetch and cq_wait, drain and complete, load and cq_wait. They
  come from the directed aborts and bus errors of the second job in its
  fetch and check, which the sample list has only in its random streams.
- Reached in the sample top only: results and results, results and drain
  (``sample_ctx_two_from_reset``, whose two jobs end their sweeps together).
- Reached by no run we tried, and not shown unreachable: load and results,
  drain and drain, complete and cq_wait.

A bus error in context 1 has no passing run under Verilator.
``ctx_bus_error_record_job1``, ``ctx_bus_error_sigma_y_job1``,
``ctx_bus_error_descriptor_job1`` and ``sample_ctx_bus_a_b_fills_lead`` pass
on the simulator of record but fail under Verilator at the memory model's
check that no transfer of the failed job is open at its completion's
response, so ``cover_bus_error1`` reads zero in both tops and
``make coverage`` fails on it. ``ctx_stream_c`` fails at the same check
after a bus error in context 0. The cause has not been found, and these runs
are a known issue. Their points other than ``cover_bus_error1`` are hit by
other runs of the plan.

Pairs of passes. Within one context the sequencer keeps its order and its
gaps (the fused pass follows the chip load after ``LOAD_GAP``, the c token
and the Σ_y pass follow the finalize token after ``C_GAP`` and ``SY_GAP``,
and the next fused pass waits for the scalar's g), so the only pair of one
context that can be back to back is its c token and its own Σ_y pass, when
the c token waited for the other context. Between the contexts, the runs
reach every order of fused pass, c token and Σ_y pass except c then c, c
then Σ_y and Σ_y then Σ_y, which came no closer than 4, 8 and 2 cycles. In
the covariance top a chip load comes right after a fused or Σ_y pass of the
other context (``ctx_abort_cq_wait_job1``, ``ctx_cq_full_both``), and the
chip loads of both contexts come back to back when both jobs wait on one
set load (``ctx_pair_k64_l16``). No sample run brings a chip load right
after another pass (2 cycles at the closest), and no run of either top puts
a fused, c or Σ_y pass right after a chip load (3 cycles at the closest), so
the orders with a chip load have no point. Build and scale passes were never back to back
with a sweep pass in either order. During a frame the arbiter grants a
sweep pass only if it ends ``SOURCE_LEAD`` (4) cycles before the next build
or scale pass may issue, and in our runs a sweep pass followed a build or
scale pass no sooner than 2 cycles after it. Two build passes of one frame
came no closer than 2 cycles apart, and a scale pass no sooner than 10
cycles after the last build pass. These distances were measured before the
builder learned to release its window on a silent source, and none of them
is proved.

Several signatures per user (``dmn_sigs_cover``, bound to the result
writer). A list point counts lists written whole at that S in that context.
``cover_sigs_contexts_differ`` counts cycles in which one context's scan
runs while the other context holds a job of another S, seen as a γ̂ store
access of its sweeps or as its list raised and waiting. The entry points
count pushed entries with a count of two or more, and at S > 1 with the
second largest γ̂ equal to a non-zero largest. ``cover_sigs_truncated``
counts lists at S > 1 written whole with LIST_OVERFLOW, and
``cover_sigs_scan_flush`` counts flushes, by an abort or a bus error, while
a scan at S > 1 still runs. The tests named were read from the coverage
data of nine runs of each top under Verilator, from ``make coverage`` on a
plan of those runs alone: the six of the table, which are now in
``dv/tests/coverage.txt``, and ``sigs_two_above``, ``sigs_scan_bus_error``
and ``sigs_back_to_back`` with their sample twins. With the six added, the
whole ``make coverage`` hits all 13 points in both tops.

====================================  ================================  ================================
point                                 covariance top                    sample top
====================================  ================================  ================================
``cover_sigs_s1_context0``            sigs_ctx_s1_s8                    sample_sigs_ctx_s1_s8
``cover_sigs_s2_context0``            sigs_ctx_s2_s4                    sample_sigs_ctx_s2_s4
``cover_sigs_s4_context0``            sigs_capacity_s4                  sample_sigs_capacity_s4
``cover_sigs_s8_context0``            sigs_ctx_s8_s1_k256               sample_sigs_ctx_s8_s1_k256
``cover_sigs_s1_context1``            sigs_ctx_s8_s1_k256               sample_sigs_ctx_s8_s1_k256
``cover_sigs_s2_context1``            sigs_scan_abort                   sample_sigs_scan_abort
``cover_sigs_s4_context1``            sigs_ctx_s2_s4                    sample_sigs_ctx_s2_s4
``cover_sigs_s8_context1``            sigs_ctx_s1_s8                    sample_sigs_ctx_s1_s8
``cover_sigs_contexts_differ``        sigs_ctx_s1_s8                    sample_sigs_ctx_s1_s8
``cover_sigs_count_two``              sigs_ctx_s8_s1_k256               sample_sigs_ctx_s8_s1_k256
``cover_sigs_tie``                    sigs_tie                          sample_sigs_tie
``cover_sigs_truncated``              sigs_capacity_s4                  sample_sigs_capacity_s4
``cover_sigs_scan_flush``             sigs_scan_abort                   sample_sigs_scan_abort
====================================  ================================  ================================

In these runs a job alone took context 0, so the points of context 1 come
from the runs with two jobs at once. No point tells an abort from a bus
error, because the result writer sees both as a flush. ``sigs_scan_bus_error``
and its sample twin hit ``cover_sigs_scan_flush`` too, but are not in the
plan.

Port register of the sample stream (``dmn_stream_skid_checker``, bound to
the sample top so that it also sees the builder's room). ``cover_two_held``
counts cycles with both registers full, and ``cover_full_source_stalled``
those of them in which the source still offers a beat against a low
smp_tready. ``cover_held_room_low`` counts cycles in which a beat waits in
the register because the front end's frame is open but the builder has no
room for it (``frame_room`` low). ``cover_disabled_drop`` counts beats taken
and dropped while STREAM_ENABLE is 0, and ``cover_held_at_disable`` a beat
still held in the cycle the stream is disabled. The tests named were read
from the coverage data of the 134 small-build sample tests other than the
idle tests, run under Verilator with ``make coverage`` on a plan of those
tests.

====================================  ================================  ================================================
point                                 covariance top                    sample top
====================================  ================================  ================================================
``cover_two_held``                    (not in this top)                 sample_missing_tlast
``cover_full_source_stalled``         (not in this top)                 sample_missing_tlast
``cover_held_room_low``               (not in this top)                 sample_ctx_random_gap_l16, sample_halt_a_b_flowing
``cover_disabled_drop``               (not in this top)                 sample_after_reset
``cover_held_at_disable``             (not in this top)                 sample_missing_tlast
====================================  ================================  ================================================

Both registers fill only when the front end refuses a beat that it wanted
in the cycle before. In these runs that happened only after a beat M·L
without tlast, in ``sample_missing_tlast``, ``sample_ctx_missing_tlast_b``,
``sample_sigs_ctx_random`` and ``sample_sigs_random_faults``. The builder's
room never filled them, so that case has no point. smp_tready follows the
front end's wish, and the wish already counts the builder's room of the next
cycle. A single beat can still wait for room. In ``sample_halt_a_b_flowing``
on the simulator of record, a probe in a scratch copy showed the beat let
in as a window release ended, and a pass of the other context, granted in
the release's last cycle, kept the room low for four cycles. That the
register never fills for lack of room is not proved, and the full-build
sample tests were not run for these counts.

Mutants
-------

A mutant is a one-line fault planted in a copy of the RTL, to see whether the
tests notice it. The table ``dv/mutants/mutants.tsv`` gives for each row the
file, the old and the new line, the unit, the class (control or datapath) and
the test that should catch it. ``make mutants`` copies the tree once for each
row, replaces the line, elaborates every top that reads the file in the
test's build and runs the test, ``MUTANT_JOBS`` rows at a time. Chosen rows
run with ``make mutants MUTANTS="M62 M63"``. Each test must first pass on the
unchanged tree, and the RTL of the product is never changed.

A row is killed when its test fails after the testbench, a checker or a bus
model has reported, and the testbench's cycle watchdog counts as such a
report. A build error, a wall-clock time-out or a simulator stop before the
testbench has reported is no kill. A row whose line no longer occurs exactly
once, or whose copy does not elaborate, is left out of the score. Every
scored row must be killed, proved equivalent by eqy, or waived with its
reason, and the whole table allows two waivers at most. Each proof has its
own configuration in ``dv/mutants/eqy``, named after the row, and
``make mutants`` runs it every time, so a row that claims a proof fails when
the proof does.

A mutant can make a checker report in every cycle until the watchdog stops
the run, which once filled the disk of a CI run. The test runner and the
mutant runner therefore keep only the first 16 MB and the last 4 MB of a
command's output in its log, with a line that says how much was left out.
The verdict reads the closing lines, which are always kept.

Rows are drawn by ``dv/mutants/draw.py``. It orders the eligible lines with
shuf from a named seed, takes the requested number of control and datapath
lines in that order, and changes each with the first operator of a fixed list
that applies, starting at a place in the list chosen by a hash of the line. A
line is control logic when a word of the name it drives (of the condition,
for an if) names control, such as a state, a valid, a count, a context or a
request. Lint sinks (names ending in ``_unused``) are never drawn, because
nothing reads them. Draws only append rows, and each draw writes its own
command and seed above its rows, so it can be made again on the same RTL.

Draw on the two job contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M62 to M91 come only from the lines of ``rtl/`` added or changed after
release 1.0 (``--since fbed94c``), 15 in control logic and 15 in the
datapath. The covariance builder, the stream front end and the pass arbiter
were left out while a design fix was still changing them. Each row first named the fastest unit run of its unit. Rows
on a saturation flag were then pointed at a run that saturates, the build
pass row at a build run, and rows in a one-context branch at the
one-context DMA run.

The first run of the 30 rows killed 18. We closed the 12 survivors as
follows, and none of them showed a fault in the design:

=============  ==================================  ===============================================
rows           change                              resolution
=============  ==================================  ===============================================
M62, M90       one-context branches of the burst   ``axi_dma_one_context`` kills both; the
               queue and of the write engine       two-context DMA run never builds them
M69            a flushed signature load is never   ``job_ctrl_1`` kills it, and so do
               restarted for the context still     ``ctx_abort_signatures_job0`` and
               waiting on it                       ``ctx_bus_error_signatures_job0``;
                                                   ``job_ctrl_2`` aborts too rarely
M85            b flag raised for the wrong clamp   ``datapath_16_16_stress`` kills it
               codes
M77, M82       h flag given to the context of the  the pair runs of ``tb_datapath`` did not
               previous token; b flag never        check the flags. They now check, at the end
               raised                              of each update's Σ_y pass, that a context's
                                                   flag rose exactly when the model clamped h,
                                                   b or a Σ⁻¹ element of that context in that
                                                   update. ``datapath_pair_16_12_im_sat`` kills
                                                   both
M83            the engine reports datapath         no run had a job whose first clamp was h,
               saturation only when h and the      because q clamps first in every stress job.
               array saturate in one cycle         ``datapath_16_16_h_first`` is such a job
                                                   (found by drawing seeds with the model) and
                                                   kills it
M88            Σ⁻¹ write clamps never raise the    every Σ⁻¹ clamp of the pair runs came with a
               flag                                clamp of h or b in the same update.
                                                   ``datapath_pair_16_12_si_clamp`` has an
                                                   update of context 0 that clamps Σ⁻¹ elements
                                                   alone, and kills it
M86, M87, M89  defaults of the column's context    proved equivalent by eqy: the context bit
               selects                             always matches one context, whose value
                                                   overrides the default
M91            reset value of a column's b flag    proved equivalent by eqy with the flag
                                                   hidden in the first cycle after reset; the
                                                   sequencer counts the flag only outside IDLE,
                                                   which no job reaches in that cycle
=============  ==================================  ===============================================

Draw on the builder, the stream front end and the pass arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the window fix had landed, rows M92 to M99 were drawn from the lines of
those three units changed since release 1.0, 5 in control logic and 3 in the
datapath. No line of the pass arbiter was drawn. The stream unit bench
contains the builder with its window to the pass arbiter tied off, so
``stream_16`` is named for the builder rows as well as for the front end's.
The window release (M94) is reached only at the top level.

We ran the eight rows with ``make mutants MUTANTS="M92 ... M99"``. Six were
killed by their first test. The two survivors showed no fault in the design:

=============  ==================================  ===============================================
rows           change                              resolution
=============  ==================================  ===============================================
M94            the silence counter never counts,   ``sample_ctx_hold_first_l16`` needs no release
               so the window is never released     at L = 16. ``sample_ctx_random_gap_l16`` kills
                                                   it, because no beat inside the second frame is
                                                   refused
M99            a frame begins as soon as the       the build then starts while the head of the
               builder has room, open or not       stream drops a failed job's frame and claims
                                                   the whole window, which no test held long
                                                   enough to matter. In
                                                   ``sample_ctx_param_running_held`` the source
                                                   holds that frame until the other job
                                                   completes. Under the mutant that job never
                                                   completes
=============  ==================================  ===============================================

After the test columns were changed, all eight rows were killed in one run of
``make mutants`` on those rows. The other rows of the table were not run
again.

Draw on the pass arbiter and the window release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pass arbiter is new since release 1.0, and rows M100 to M106 were drawn
from its lines (``--since fbed94c``), 4 in control logic and 3 in the
datapath. Rows M107 and M108 were drawn from the builder's lines changed by
the window release (``--since 5177f55``), one of each class. The rows that
the earlier draws took were left out, as every draw does.

In the first run the arbiter rows named the draw's default for a unit
without a run of its own, ``datapath_pair_16_16``. Its pair mode drives the
datapath units around the engine, so the arbiter's grants reach nothing and
M100 to M105 all survived. The draw now names ``engine_16_k64`` for the
arbiter, where the two jobs share the engine and its context checker
watches the grants. The unit benches tie the builder's window off, so M106
named ``sample_ctx_random_gap_l16`` from the start. We then ran the nine rows
with ``make mutants MUTANTS="M100 ... M108" MUTANT_JOBS=2``, in 165 s:

=====  ==================================  =================================  ============================================
row    change                              test                               result
=====  ==================================  =================================  ============================================
M100   the reset branch is taken out of    ``engine_16_k64``                  killed: both sequencers issue in one cycle
       reset, so no pass holds the
       arbiter
M101   the grant is never raised           ``engine_16_k64``                  killed: a context asks for more than
                                                                              HALF + 1 cycles without a window or grant
M102   no context is ever picked           ``engine_16_k64``                  killed, as M101
M103   the pass in flight is dropped in    ``engine_16_k64``                  killed: both sequencers issue in one cycle
       every cycle without a flush
M104   the remaining count counts up, so   ``engine_16_k64``                  killed, as M101
       a pass holds the arbiter until
       the count wraps
M105   turns are counted from              ``engine_16_k64`` (survives)       proved equivalent by eqy: the owner index
       last_q - offset                                                        is one bit, and last_q - offset has the
                                                                              parity of last_q + offset
M106   the blocked flag is raised only     ``sample_ctx_random_gap_l16``      killed: no beat inside a frame is refused,
       for a pass that fits, which is                                         because the window is never released
       always granted
M107   the silence counter is cleared      ``sample_ctx_random_gap_l16``      survived ``sample_bitexact_a``, which runs
       while the source is silent and                                         one job. Killed by the named test: the
       counts while it is not                                                 window is released only in a silent cycle
                                                                              after 16 that were not, with a pass
                                                                              blocked, which never happened, and no
                                                                              beat was refused
M108   ``frame_here`` is low for the       ``sample_ctx_hold_mid_frame_l16``  survived ``sample_bitexact_a``. While a
       frame the builder is building,                                         frame builds the window stays zero and a
       high for the other context's                                           silent source is never quiet, so the first
                                                                              job cannot sweep while the source holds
                                                                              the second job's frame. Killed by the
                                                                              cycle watchdog
=====  ==================================  =================================  ============================================

No survivor showed a fault in the design, and none needed a new test. The
other rows of the table were not run again.

Draw on several signatures per user
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M109 to M116 were drawn from the lines changed since release 1.1
(``--since a50111c``) in the list scan, the result writer, the job fetch and
the register file, 4 in control logic and 4 in the datapath. The list scan
is a new unit, so every line of it could be drawn. The changed lines of the
job fetch and of the register file are shifts, case items and conditions
that span several lines, which no operator of the list changes, so the draw
took none of them. The draw knows no test of the list scan and named
``datapath_pair_16_16``, whose bench does not contain it. The six scan rows
therefore name ``result_writer``, whose bench runs the scan at S = 1 to 8
against its own reference, with the scan checker bound.

We ran the eight rows with ``make mutants MUTANTS="M109 ... M116"
MUTANT_JOBS=2`` in 92 s. Every row was killed by its first test, out of the
29 cases of the bench:

=====  ==================================  ============================================
row    change                              result
=====  ==================================  ============================================
M109   the list's busy flag drops in       killed in all 29 cases: results_done never
       every cycle without results_done    comes, and the bench's watchdog stops the
                                           case
M110   the scan counts as done while no    killed in all 29: the writer checker sees
       scan runs                           results_done with writes left
M111   the counts of a context are         killed in all 29: the counts read zero
       cleared in every cycle but a
       results start
M112   the read pointer moves only in      killed: the scan checker sees signature 0
       cycles without a read               read again
M113   the scan ends after its first       killed in all 29: list entries are missing
       read
M114   the data value and count are        killed in 27: the scan checker sees a data
       written at S = 1 and left zero      value or count at S = 1. The two
       at S > 1                            capacity-zero cases at S = 1 and 2 list
                                           nothing and pass
M115   every signature is taken as the     killed in all 29: the list entries differ
       last of its user                    from the reference
M116   one user more than the capacity     killed in 9: the cases whose list is cut
       is listed                           (two contexts, flush, truncation and
                                           capacity zero), by the scan checker and
                                           the bench
=====  ==================================  ============================================

No row survived, so no test or proof was added.

Draw on the registered stream port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the port register of the sample stream (``dmn_stream_skid``) was in,
rows M117 to M122 were drawn from its lines and from the lines of the stream
front end changed since release 1.1 (``--since a50111c``), 3 in control logic
and 3 in the datapath. The stream unit bench drives the front end through a
port model of its own, without the port register, and the draw knows no test
of the register, so the two register rows first named ``sample_bitexact_a``,
the fastest sample test that requires one beat a clock. The front end rows
kept the draw's ``stream_16``.

The first run, ``make mutants MUTANTS="M117 ... M122" MUTANT_JOBS=2``, killed
four rows in 142 s. The two survivors showed no fault in the design, and each
is killed by an existing test:

=====  ==================================  ===================================  ==========================================
row    change                              test                                 result
=====  ==================================  ===================================  ==========================================
M117   a beat taken while the head         ``sample_ctx_missing_tlast_b``       survived ``sample_bitexact_a``, where the
       register is held is lost, because                                        register never holds two beats. Killed by
       the second register's valid flag                                         the named test: in the two cycles of low
       is not set                                                               tready after a beat M·L without tlast a
                                                                                beat lands in the second register, and
                                                                                the port register checker sees it lost
M118   a context's fill ends at any beat   ``stream_16``                        killed: the front end checker sees the
       taken, or at the end of its frame                                        port refused while the frame flows
       without a beat                                                           and the bench's watchdog stops it
M119   a beat counts as accepted while     ``stream_16``                        killed: the front end checker sees a
       none is held                                                             stream error without a bad beat
M120   the front end asks for its clock    ``sample_abort_idle``                survived ``stream_16``, which runs the
       whenever a frame is owed or the                                          front end on the free clock and reads no
       stream is disabled                                                       clock request. Killed by the named test:
                                                                                the source gate checker sees the gate
                                                                                open while an owed frame waits
M121   a held beat stops the port as a     ``sample_bitexact_a``                killed: the port register checker sees
       tlast would                                                              tready low where the front end wished
                                                                                for a beat
M122   the port is wished open only for    ``stream_16``                        killed: the bench and the front end
       a drop that is also a flowing                                            checker see port_wanted low while the
       frame                                                                    frame flows
=====  ==================================  ===================================  ==========================================

M120 also opens the front end's gate whenever STREAM_ENABLE is clear.
``idle_after_reset_sample``, ``idle_after_job_sample`` and
``idle_after_abort_sample`` all passed under it, so no idle test shows that
the gate stays closed while the stream is disabled and no frame is owed.

With the final test columns, all fourteen rows of the two draws were run
together with ``make mutants MUTANTS="M109 ... M122" MUTANT_JOBS=2`` and all
fourteen were killed, in 70 s. No row of the two draws needed a new test, a
proof or a waiver, and the table's waivers stay at M08 and M57 (whose line
is gone). The other rows of the table were not run again.

Draw on the disabled stream and the halt clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mends of a fill that runs when STREAM_ENABLE falls and of the halt
clear changed three lines. The draw (``--since 45d5f63``, seed in the
table's comment line) found one of them eligible, the register file's
halt-clear pulse, and M147 turns its ``&&`` into ``||``, so that a set
ERROR.HALT releases the halt without any clear. ``halt_clear_sweep`` kills it
through the halt checker's ``release_after_clear`` (``make mutants
MUTANTS="M147 M60"``, 42 s), and M60 on the same register's reset line was
proved equivalent again by eqy. The two changed lines of the stream front
end are parts of statements that the draw does not take, so no row covers
them. The front end's checker, proof and unit bench fail on their absence
instead, as the commit that added each check records.

CI time
-------

CI runs the six steps of the test command in one make call,
``make -k -j N --output-sync=target formal coverage mutants test lint elab``,
with N the number of cores. Make starts the steps in that order, the slowest
first, and every runner takes each of its jobs from make's job slots, so that
N jobs run at once across all steps. The log keeps each step's output
together, and every step ends with a line that gives its start and end time
and length (``step coverage: 10:02:11 to 10:15:40, 809 s``). The CI script
adds the start and end of the whole run. The requirements aim at half an hour
for a whole run on a clean clone.

Release 1.1 ran the steps one after the other and took 42 minutes on a quiet
machine of eight cores. Much of that time the machine waited on one job: the
Verilator build of the test subset, the coverage images, the two stream front
end inductions, which came last in name order, and the longest coverage runs.

Breakdown
~~~~~~~~~

We measured each step alone on a clone of commit c557a9e, with at most three
cores (``taskset -c 0-2``) of a machine that other jobs loaded to a load
average of 5 to 45. The CPU time is the user and system time of the step and
of all it started, which varies less with the load than the wall-clock time
and is what the cores of a CI run must share.

=========================  ==========================  =======  ========  =====================================
make target                jobs                        CPU (s)  wall (s)  longest job, wall (s)
=========================  ==========================  =======  ========  =====================================
``make lint``              16                          158      64        one Verilator lint, 30
``make elab``              8                           17       7
``make test``, unit runs   45                          281      95        datapath_build_128_128_m256_sat, 21
``make test``, covariance  161 tests                   2,158    833       early_exit_full_exact, 118
``make test``, sample top  123 tests                   1,437    598       sample_ctx_second_frame_l100, 104
``make test``, Verilator   one image, 9 tests          488      399       the image, 309
``make coverage``          five images, 95 runs        3,360    1,623     ctx_stream_c, 411, after its image, 396
``make formal``            69 tasks                    2,294    1,179     ``dmn_stream_rx:two_end``, 447
``make mutants``           29 product runs, 108 rows   1,005    344       M62, 30
=========================  ==========================  =======  ========  =====================================

In all the steps took 11,200 CPU seconds, or 23 minutes of eight busy cores.
The simulator of record spreads each run over two threads, so a test's CPU
time is about twice its length on a free machine. The inductions
``dmn_stream_rx:two`` and ``two_end`` took 269 s and 447 s here, at the end of
the run when the load had fallen. The Makefile gives 11 to 15 minutes for the
first of them from earlier runs, so both start first.

On commit bccb8f3, with the registered stream port and the list scan proof,
``dmn_stream_rx:two`` took 1,290 s (1,210 s CPU) and ``two_end`` 390 s, the
list scan proof added tasks of 210 to 311 CPU seconds (``control``,
``control_depth32`` and ``second_bounded``), and its task ``entry_s4`` ran
out of the runner's 30 minutes. These ran with ``dv/formal/run.py --only``
as ``make formal`` runs it, on three loaded cores. A task of 20 minutes sets
the length of a whole run by itself, so the slowest tasks start first, and
every minute added to the slowest one adds a minute to CI.

Schedule
~~~~~~~~

- All steps run side by side under the one job limit of make. The test
  runner, the unit runner (``dv/run_units.py``), the coverage, proof and
  mutant runners read make's job slots through ``dv/job_slots.py`` and fall
  back to their own ``-j`` when make has none.
- The longest jobs of each step start first. ``dv/formal/run.py`` starts the
  tasks that took a minute or more, slowest first, ahead of the rest.
  The test runner starts full-build tests first, then job streams, then tests
  with more jobs. A runner's jobs get their slots in the order it asked for
  them. Coverage builds the two testbench images before the unit images,
  and the runs of each image start as soon as that image is built.
- The coverage images of the top-level testbench are built by
  ``dv/build_model.py`` with the design's code at -O1 and the test code at
  -O0, in place of everything at -O0. In ``make coverage`` the 95 runs then
  took 464 s in all in place of 3,001 s, and ``ctx_stream_c`` 46 s in place
  of 411 s (the second run saw a lighter load). The report was the same to
  the last hit count. An image takes about 520 CPU seconds to build, on two
  cores in about nine minutes.
- The Verilator subset of ``make test`` runs on the covariance top's coverage
  image, so that image is built once. Images are kept in ``build/images``,
  in a folder named after the compile command. A runner locks the folder
  while it builds, and a second runner waits for the lock, handing its job
  slot back to make meanwhile, and then keeps the image. A stamp of the
  command and a digest of the sources decide whether an image in the folder
  can be kept, so a later ``make test`` or ``make coverage`` also reuses it
  while no source has changed.
- The simulator of record keeps its compiled image under the path of the
  file list. Each test used to write its own list, so every test compiled
  the testbench again, one to five CPU seconds each. The test runner now
  writes one list for each build, top and context count that has more than
  one test (``build/test/sim-<build>``), and the unit runner one for each
  bench and build, so that their runs share one compiled image.
- ``make test`` runs as four parts, ``test-units``, ``test-covariance``,
  ``test-sample`` and ``test-verilator``, which make runs side by side. The
  ``test`` target prints the parts' logs in that order and the same total
  line as before.
- The rows of ``make mutants`` start as soon as their test has passed on the
  product, and the eqy proof of a row right after it.
- The test parts and the mutants run at a lower priority (``nice -n 10``),
  because each simulator run takes two threads. The proofs and the coverage
  runs, which set the length of the whole run, then keep a core each.

A whole ``.ci/run`` with these changes, on a clean clone of commit c557a9e
with an empty HOME, ran on three cores of the shared machine (``taskset -c
0-2``, so that make ran with ``-j 3``). Every step passed, with the same
counts as before (338 tests and unit runs, 69 proofs, 77 mutants killed and
the same coverage to the last hit count), in 3,285 s. It used 9,784 CPU
seconds, so the three cores were busy 99% of the time.

We expect a whole run of commit c557a9e on a quiet machine of eight cores to
take 21 to 23 minutes, and of commit bccb8f3, once ``entry_s4`` is decided
in time, 24 to 27 minutes. The 9,784 CPU seconds fill eight cores for 20.4
minutes, and the proofs of bccb8f3 add about 2,000. The longest
chains start in the first minute and are shorter: the coverage image of the
covariance top and then its longest run (about ten minutes), and the slowest
induction (7.5 to 15 minutes). The run is therefore bounded by the total
work, plus a tail of a minute or two in which fewer than eight jobs are left.
No whole run on eight free cores has been made yet, and the step lines of
the next CI run give the real figure. A whole ``.ci/run`` on a clean clone
of commit bccb8f3, with the code of several signatures per user, ran on the
eight cores beside other jobs (load average about 25) and passed in
2,213 s: mutants by 1,669 s, coverage by 1,530 s, formal by 2,043 s (83
tasks), and the top-level tests of the covariance top last, at 2,213 s.

Release 1.2
~~~~~~~~~~~

The landing CI run of commit bece76c, on a clean clone and a machine of
eight cores with nothing else running, passed in 1,436 s. Its step lines
were not kept, so we measured again: a whole ``.ci/run`` on a clean clone
of commit 69d3bce (release 1.2), with ``CI=true``, an empty HOME and no
other work on the eight cores, passed in 1,312 s (21.9 minutes), within
the half hour of the requirements. Every step started in the first second
and ended as follows.

===========================  ===========  =====================================================
step                         ended at     longest job, wall (s)
===========================  ===========  =====================================================
``make test``, unit runs     270 s        45 runs
``make test``, Verilator     488 s        one image and 9 tests
lint and elab                875 s        16 lints and 8 elaborations, each waiting for a slot
``make mutants``             1,067 s      122 rows, 99 scored
``make coverage``            1,153 s      two images of the top-level testbench, 109 runs
``make formal``              1,173 s      ``dmn_stream_rx:two``, 864
``make test``, sample top    1,214 s      ``sample_ctx_second_frame_l100``, 120
``make test``, covariance    1,312 s      ``param_error_full``, 127
===========================  ===========  =====================================================

The machine was busy from start to end, and the covariance top's tests
end last because their runs take their slots at a lower priority. The
slowest single job is the stream front end's two-context induction, which
starts first and ends at 864 s, so there is room for the whole run to
grow by about a third before one job bounds it. The CPU time of this run
was not measured. Each new feature adds to the total work, so its tests
must share the cores in the same way.

A later whole ``.ci/run`` on a clean clone of commit 4a836fb (release 1.2
with its documents), with an empty HOME and no other work, on a machine of
eight cores that reports a 2.00 GHz Xeon, passed with every test, proof,
cover point and mutant of the run above, but in 3,036 s (50.6 minutes),
outside the half hour. Each step took 2.0 to 2.6 times as long as above
(2.3 for the whole run): unit runs ended at 701 s, the Verilator tests at
968 s, mutants at 2,473 s, formal at 2,542 s, the sample top's tests at
2,805 s and the covariance top's at 3,036 s. Both runs did the same work;
what made the second machine slower was not looked into, and the earlier
machine's clock was not recorded. The half hour is met on the first
machine only.

Netlists
--------

``make gate`` runs after ``make pnr``, outside CI. The equivalence checker
is to prove each routed netlist equal to its RTL, with the RAM macros as
black boxes on both sides, and an undecided proof counts as a failure. The
layout's synthesis keeps the large units as modules, so the proof runs unit
by unit: the top's own logic against the RTL with the kept units as black
boxes, each kept unit against its RTL, and the routed netlist against the
synthesized one. Every job proves on both tops. The synthesized netlist of
each top runs one bit-exact test with two jobs at different signatures per
user (``ctx_port_pair_sigs_k64_l16`` at S = 2 and 8, and
``sample_ctx_port_pair_sigs_l16`` at S = 8 and 2) on the simulator with the
kit's cell models and our macro models. The testbench then has no internal probes and only the
checkers that it places itself, because the binds name RTL modules, so the
sample top's Σ_y triangle is not compared before the sweeps. The results in
memory and the completion entry are compared as in every bit-exact test. The
bench ``tb_gate_reset`` starts each synthesized and routed netlist with no
initial value anywhere, memories included, and checks that PREADY, PSLVERR,
every AXI VALID and READY, ``smp_tready`` and ``irq`` are known from the
second cycle of reset to 200 cycles after its release. Both targets were
run end to end on the release 1.2 RTL (commit 3666e7d).

The netlist tests run two jobs on one set that sweep together, bit-exact,
and read only ports and registers. Every job of the two tests requires the
model to list a user with two signatures above the threshold, so the list
entries carry data values, counts and second largest γ̂ that the comparison
with the model's entries must match. ``ctx_port_pair_k64_l16`` and
``sample_ctx_port_pair_l16``, the netlist tests of release 1.1, stay in the
test lists.

Several signatures per user
---------------------------

From release 1.2 a job can give each user S = 1, 2, 4 or 8 signatures
(interface chapter, section Users and signatures). The sweeps do not
change, so the tests of this section look at the list scan, the registers
that show S, and the faults that can end a scan. They are named ``sigs_*``
in the covariance list and ``sample_sigs_*`` in the sample list, which runs
the same cases on the sample top, and their test tasks are in
``dv/tb/tb_tests_sigs.svh``. The jobs use K = 64 and L = 16 on the small
build unless the table says otherwise. The generator draws the active
users and their data values per user and writes log2 S into descriptor
byte 0x27.

Every list is compared with the model bit for bit, as in every other test.
On top of that, the testbench groups the model's final γ̂ of every
signature (the ``gamma`` lines of ``expect.hex``) by the rule of the
interface chapter and compares the result with the model's list, with the
model's completion counts and LIST_OVERFLOW flag, and with the list the
design wrote. Before the first job it checks the rule against the worked
example of that chapter (user 37 at S = 4), so a slip shared by the model
and the RTL cannot pass unseen. Each test prints how many written entries
had a count of two or more and how many had a tie (``MEASURE sigs_list``).

The end of every test checks each write burst in the memory model's log
against the job regions: a list write must lie below list base + 16 ×
capacity, with the capacity in users. A reset inside a test clears that
log, so the bursts before the reset went unchecked. The new include
therefore also checks every result burst as its address is taken, in every
test of both lists, by the same rule.

============================  ==================================================
test                          case
============================  ==================================================
``sigs_bitexact_*``           one job at each S at K = 64, and S = 8 at K = 256
                              (32 users); after each job JOB_SIGS and both
                              banks' CTX_JOB_SIGS read the S of the last job
                              that passed its check, and zero in the unused
                              bank
``sigs_s1_release_list``      an S = 1 job whose list must equal, bit for bit,
                              the list that release 1.1's model wrote for the
                              same job (design review row D2). The stored list
                              is in ``dv/tests/cases``, with the command that
                              made it, and ``+EXPECT_LIST`` names it
``sigs_back_to_back``         S of 8, 1, 4 and 2 in turn on one resident set,
                              which is read only once
``sigs_ctx_s1_s8``,           two jobs on one set with different S, one in each
``sigs_ctx_s2_s4``,           context, sweeping together and both bit-exact.
``sigs_ctx_s8_s1_k256``       While both contexts hold their jobs, each bank's
                              CTX_JOB_SIGS shows its own job's S and JOB_SIGS
                              that of the job checked last, and the banks keep
                              them after the jobs end. The ``_one_context``
                              line runs the first pair on a build with one
                              context
``sigs_two_above``            design review row D3: three users that send two
                              of their signatures, with the count and the
                              second largest γ̂ in the list
``sigs_tie``                  two signatures of one user at equal power, whose
                              γ̂ end equal, and two whose γ̂ saturate; the data
                              value must be the lower index and the second
                              largest equal to the largest
``sigs_capacity_s4``          at S = 4 a capacity of 3 users, reached with the
                              count of users above the threshold exact, and a
                              capacity of 0
``sigs_param_contexts``       log2 S of 4, 5, 128 and 255 fail their check in
                              context 1 while context 0 runs a job at S = 4,
                              and again in context 0 while context 1 runs one;
                              a capacity of K/S + 1 fails and one of K/S runs.
                              The context of each failed job is derived from
                              the jobs running at its fetch, whose contexts
                              are read from the banks, and no failed field may
                              reach JOB_SIGS or CTX_JOB_SIGS
``sigs_scan_abort``,          job 0 (K = 256, S = 8) aborted, answered with
``sigs_scan_bus_error``,      SLVERR or reset 200 cycles after its context shows
``sigs_scan_reset``           phase 5, while job 1 on the same set (S = 2)
                              sweeps in context 1. Job 1 scans after the
                              fault and job 2 (S = 2) follows in context 0,
                              and both must be exact. After the reset an APB
                              read runs in the first cycle, every register and
                              both banks read zero, and two jobs reload the
                              set
``sigs_same_cycles``          the same job at S = 1 and at S = 8, in two pairs
                              of runs with a reset and an empty memory before
                              each run; the whole-job cycle counts of a pair
                              must be equal
``sigs_ctx_stream_*``,        the random two-context streams with S drawn for
``sigs_random_faults``        every job (``--random-sigs``), and illegal log2 S
                              among the parameter errors
============================  ==================================================

The scan reads one γ̂ a cycle from the end of the sweeps, so a fault less
than K cycles after phase 5 shows lands inside it, less the few cycles the
polling of the bank takes. The scan tests require the fault within
K − 32 cycles and a list burst of job 0 before it, which shows that the scan
had begun. With the abort at 300 cycles instead of 200 the job had already
completed, so the scan of 256 signatures ends between the two. In the bus
error test the error response is that of job 0's last record write, held
from before the scan until the fault cycle, so it lands in the scan
whatever the list bursts do.

The cycle test runs the bus model with no stalls, a fixed latency and no
reordering, and gives both runs of a pair the same list capacity, none in
the first pair and 8 users in the second, which both runs fill. The list
bursts are then the same, and only the scan could differ. Runs whose lists
differ in length write different bursts, so their cycle counts differ for
that reason alone, and such pairs are not compared.

One case runs in the covariance top only. The tie at equal power needs a
Σ_y built from two signatures alone, which no stream of samples gives, so
the sample top has only the saturated tie.

The random streams draw every S in each list, but with their seeds only
``sample_sigs_ctx_random`` draws an illegal log2 S. The field's check is
tested by ``sigs_param_contexts`` and ``sample_sigs_param_contexts``.
