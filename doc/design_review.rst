Design review
=============

Before any RTL was written, the microarchitecture plan was reviewed against
the requirements alone. Concrete cases were worked through it step by step,
its budgets were recomputed, and each fault was reported with its failing
case. A second review of the corrected plan followed, and its cases are
rows 10 to 13. A third review took the sample variant's covariance build
through the lanes and the power controller as built, and its cases are rows
14 to 19. The second job context was reviewed the same way before its RTL
was written, and its cases are rows C1 to C5. So were several signatures
per user in release 1.2, whose cases are rows D1 to D3 in a table of their
own below, and cell-free combining in release 1.3, rows E1 to E5. The tables keep every finding, its fix and the test or run that
covers it. Test names refer to the top-level test lists
(``dv/tests/tests.txt`` and ``dv/tests/tests_sample.txt``) unless a unit
run or a make target is named.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - The rank-1 update printed as Σ⁻¹ + d·bbᴴ/(1 + dc) is not the inverse of
       Σ + d·aaᴴ. After one update at L = 100, σ² = 0.1 and d = 0.5 the
       user's c is 1998 instead of 1.996, and a default job passes 2²⁰ in
       Σ⁻¹ within the first sweep.
     - critical
     - g = −d/(1 + dc), the Sherman–Morrison sign, in both models and the
       RTL. The datapath chapter explains the sign.
     - ``make model-check`` (Σ⁻¹ against a direct inverse after every
       update, and the printed sign shown to fail); every bit-exact test;
       ``make roc``.
   * - 2
     - The γ̂ store is never cleared between jobs. A user active in job 1
       and silent in job 2 starts job 2 with job 1's estimate, and after
       reset the store holds random data.
     - critical
     - γ̂ reads as zero throughout sweep 1, and every visit writes the store
       (see row 11).
     - ``stale_gamma``; ``bitexact_k64_l16_b`` and ``reset_mid_traffic``
       start from a random initial state.
   * - 3
     - The Σ_y pass sent only native lanes to the tree. At L = 100 element
       (64, 65) sits in a reflected lane of wordline 63, and 630 of 4,950
       off-diagonal terms of q are lost. At L ≤ 65 the fault is invisible.
     - major
     - Every lane whose row and column are present sends its term, native
       or reflected.
     - Bit-exact tests at L = 16 on the 16-lane build (reflected rows
       present); ``perf_update_l100`` (bit-exact at L = 100); unit runs
       ``datapath_128_100`` and ``datapath_128_128``.
   * - 4
     - Sample variant: the first covariance-build pass reads unwritten Σ⁻¹
       wordlines as I/σ², so every Σ_y diagonal carries a bias of
       (1/σ²)/M.
     - major
     - An unwritten wordline reads as zero in build passes and as I/σ² in
       fused passes.
     - ``sample_bitexact_a`` to ``sample_bitexact_d`` (the Σ_y triangle is
       compared with the model before the sweeps); unit runs
       ``datapath_build_*`` (a stale build pass first, so the flag clear
       matters).
   * - 5
     - The stream falls out of step with the descriptors after a sample job
       that ends without consuming its samples (parameter error, abort with
       a stalled source).
     - major
     - tlast marks a job's last beat; the front end counts frames owed and
       drops beats through the next tlast. No completion waits for the
       stream. Specified in the interface chapter, section Sample stream.
     - ``sample_param_error``, ``sample_param_error_queue``,
       ``sample_abort_stalled``, ``sample_abort_before_fill``,
       ``sample_early_tlast``, ``sample_missing_tlast``.
   * - 6
     - Abort during a signature load: a job with the old tag finds tag,
       base, K and L equal, skips the reload and completes with status OK
       on corrupted chips.
     - major
     - The set is invalid from before the first store write of a load until
       its last beat lands with OKAY.
     - ``abort_mid_load``, ``bus_error_old_tag`` (the job with the old tag
       must reload and match the model); ``signature_reuse``.
   * - 7
     - The access-count target "read exactly once" contradicts the written
       flags, and skipping the write of a zero rank-1 term breaks "written
       once" on about 72% of default updates.
     - medium
     - A read served from a flag counts as the wordline's read. A wordline
       is written once in an update whose rank-1 term is non-zero and never
       otherwise, which saves that share of Σ⁻¹ write energy.
     - ``perf_access_l128`` (one read per wordline per update, writes
       exactly in the updates the model says carry a term, never two);
       ``ctx_perf_access_l128`` (the same for each context while both
       run).
   * - 8
     - Abort arriving while the job's completion write is in flight could
       give a duplicate entry or abort the next job.
     - minor
     - Abort acts only before the completion write is issued, and names
       its job (row 13).
     - ``abort_at_completion``, ``abort_stale_pointer``; the job
       controller's formal proofs that every fetched descriptor gets
       exactly one completion, within 16N + 2 cycles when no wait of its
       environment exceeds N, and ABORTED only from an abort naming it.
   * - 9
     - The cycle budget left out forming h = g·b_row (2–3 cycles) and
       under-counted the scalar tail (26–34 cycles).
     - minor
     - Budget revised to at most 203 cycles per update at L = 100 against
       225.
     - ``perf_update_l100``; the whole-job count of ``make fullsize``.
   * - 10
     - Sample variant with power gating: after an abort with nothing queued,
       the gates close while the front end still owes a frame. The rest of
       the frame, tlast included, goes into a stopped clock, and the next
       job's frame is dropped as the owed one.
     - major
     - The front end keeps its owed count while the gates are closed and
       drops the owed frame as its beats arrive. As first fixed, its gate
       stayed open while a frame was owed. Row 18 gives the present form.
       Specified in the interface chapter, sections Sample stream and Power.
     - ``sample_abort_idle``, ``sample_abort_idle_drop``,
       ``idle_after_abort_sample``.
   * - 11
     - An update rejected in sweep 1 (c ≤ 0 after rounding) wrote nothing,
       so the γ̂ store kept the previous job's estimate for that user, which
       sweep 2 and the result scan then read.
     - major
     - Every update writes the γ̂ store, a rejected one with its old value,
       which in sweep 1 is the zero read.
     - ``stale_gamma_rejected`` (a job with large estimates, then a job in
       which every sweep-1 update is rejected because c rounds to zero);
       ``stale_gamma``.
   * - 12
     - After a reset in mid-frame with the radio still running, the next job
       takes the rest of the old frame, and every later job takes the
       previous occasion's samples with status OK.
     - major
     - After reset the front end drops every beat until software, having
       stopped the source at a frame boundary, sets CTRL.STREAM_ENABLE.
       Specified in the interface chapter.
     - ``sample_reset_mid_frame``, ``sample_after_reset``; unit runs
       ``stream_16`` and ``stream_128``.
   * - 13
     - An abort meant for a finishing job can abort the next queued job,
       because the register write does not say which job it means.
     - major
     - The ABORT write carries the descriptor's ring index and wrap bit and
       is ignored unless they match the running job.
     - ``abort_at_completion`` (an abort on each cycle around the job
       change), ``abort_stale_pointer``; the job controller's formal proof
       that only an abort naming the running job, index and wrap bit, gives
       ABORTED.

   * - 14
     - The stream rules counted beats from 0 but put tlast on "beat M·L".
       At M = 16 and L = 8 a correct tlast on the 128th beat read as early,
       and a missing one would only be found on the next frame's first
       beat.
     - medium
     - Beats are counted from 1 in the interface chapter, so tlast is on
       beat M·L, the last one.
     - Every sample test (tlast on the last beat gives OK);
       ``sample_early_tlast``, ``sample_early_tlast_last``,
       ``sample_missing_tlast``.
   * - 15
     - A lost or an extra tlast put every later frame out of step. After a
       frame of 128 beats without tlast, the owed frame dropped the next
       job's frame and every later job completed with OK on its
       neighbour's samples.
     - medium
     - The completion of a STREAM_ERROR job clears CTRL.STREAM_ENABLE, so
       later sample jobs end with STREAM_ERROR until software realigns the
       stream and sets it again.
     - ``sample_early_tlast``, ``sample_early_tlast_last``,
       ``sample_missing_tlast`` (a job queued before realignment ends with
       STREAM_ERROR, the last job runs after it); unit runs ``stream_16``
       and ``stream_128``.
   * - 16
     - Two changes of the owed count in one cycle (a job adding one while an
       owed tlast is dropped), and a job that fails while its fill runs,
       had no stated outcome.
     - medium
     - The two changes cancel, and a failed or aborted job stops taking
       beats when it is flushed, owing its frame exactly when its tlast
       came later. Specified in the interface chapter; the design already
       did this.
     - The formal proof of the stream front end (``make formal``,
       unbounded), and unit runs ``stream_16`` and ``stream_128``, in which
       a job that never filled ends in the cycle an owed tlast is dropped.
       The front end's checker models the count every cycle in every sample
       test and unit run.
   * - 17
     - A job that started to fill with STREAM_ENABLE at 0 waited for good,
       because software may not set it while a job runs.
     - minor
     - Such a job ends at once with STREAM_ERROR and owes nothing.
     - ``sample_early_tlast``, ``sample_missing_tlast`` (the job queued
       while the stream is disabled); unit runs ``stream_16``,
       ``stream_128``; the checker's ``disabled_start_error``.
   * - 18
     - The Σ_y source's clock runs for as long as a frame is owed, so a
       source paused after an abort keeps the builder's y buffers clocked
       for the whole pause, although only the dropped tlast changes state.
     - minor
     - The sample source has two gates. The front end's frame position and
       owed count have their own, which an owed frame opens only in the
       cycle of its tlast, because smp_tready comes from the held count.
       The builder, with the front end's job shape and beat data, has the
       other, open only while a fill or a pass is in progress.
     - ``sample_abort_idle`` (no edge on either gated clock over the
       10,000-cycle pause), ``sample_abort_idle_drop`` (one front-end edge
       for the dropped rest of the frame); the sample source's gate
       checker in every sample test.
   * - 19
     - Every descriptor field is checked in both tops, also the fields a top
       does not use, so a Σ_y pitch of 0 fails a sample job.
     - minor
     - Kept on purpose, so that one descriptor is valid for either top. The
       interface chapter says so.
     - ``param_error_small`` and ``param_error_full`` (M, and the sample
       shift on the full build, in the covariance top),
       ``sample_param_error_unused`` (Σ_y pitch and base in the sample top).
   * - C1
     - Passes of different modes issued back to back meet on a shared unit.
       In the steady state of two contexts, context 1's last fused token and
       context 0's c token one cycle later would both drive the adder tree
       if the c token reached it early, and a build pass right after the
       other context's Σ_y pass needs the lane multipliers while the last
       Σ_y tokens still hold them.
     - critical
     - Every shared resource is used at one stage by every mode (the stage
       table of the datapath chapter). The scale pass, which reads Σ⁻¹
       early, is the one exception, and the pass arbiter leaves a
       four-cycle gap before it. The row broadcast has a second select port
       for the q path, so a fused pass at issue never meets the other
       context's Σ_y tokens.
     - The engine's resource checker (one token per shared resource a
       cycle) on every test; unit runs ``engine_16_k64`` and
       ``engine_128_100_pair`` (two contexts back to back, each bit-exact)
       and the two-context datapath runs; the pass arbiter's proofs
       (``make formal``); ``ctx_pair_k64_l16``, ``ctx_pair_l100``,
       ``ctx_pair_l128``.
   * - C2
     - Sample variant, jobs A, B and C queued before frame A arrives. A takes
       context 0 and B fails its check. With the owed count, frame A was
       dropped and frame B fed to A, which completed OK on B's samples. If
       A was in its frame when B failed, A's rest was dropped instead.
     - critical
     - A queue of frame owners in job order replaces the owed count. Each
       entry delivers the next frame to a context or drops it, and a job
       that ends early turns only its own entry, or the rest of its frame,
       into a drop.
     - ``sample_ctx_param_running``, ``sample_ctx_param_waiting``,
       ``sample_ctx_param_in_frame``, ``sample_ctx_abort_waiting``,
       ``sample_ctx_abort_in_frame``, ``sample_ctx_random_a`` and
       ``_b``, ``sample_ctx_random_faults_a`` and ``_b``,
       ``sample_random_failures`` (Σ_y of every job checked); the stream
       front end's proofs
       (``make formal``); unit runs ``stream_16`` and ``stream_128``.
   * - C3
     - Ring A (set S1), B (S2), C (S2). B waits in context 1 for context 0
       to empty. When A ends, context 0 fetches C, which waits for context
       1, and both wait for good. With C on S1, C overtakes B. A job on the
       set being loaded saw no resident set and waited for the whole of the
       loading job.
     - critical
     - No descriptor is fetched while a fetched job waits for a signature
       load. A set equal to the one being loaded counts as resident: the
       fill starts and the sweeps wait for the set's valid bit. A job whose
       awaited load fails loads the set itself.
     - ``ctx_set_change_ring``, ``sample_ctx_set_change``,
       ``ctx_from_reset_k256``, ``sample_ctx_two_from_reset``,
       ``ctx_abort_set_wait_job1`` and ``_job2``, ``sample_ctx_abort_set_wait``,
       ``ctx_abort_signatures_job0`` and ``_job1``,
       ``ctx_bus_error_signatures_job0``, ``ctx_sig_retry`` and
       ``sample_ctx_sig_retry`` (the waiting job reloads the set after the
       loading job's load fails, with nothing queued to rescue it);
       ``ctx_set_race_abort`` and ``_error`` and their ``sample_``
       versions (the loading job fails in the cycle of the second job's
       check); the random streams at two contexts, whose checker holds every
       signature load and descriptor fetch to these rules
       (``ctx_random_faults_a`` and ``_b``, ``sample_ctx_random_faults_a``
       and ``_b``); unit runs ``job_ctrl_1`` and ``job_ctrl_2``; the job
       controller's two-context proofs, among them this ring
       (``make formal``); ``fullsize_sample_two_contexts`` in
       ``make fullsize`` (two default sample jobs from reset, 3,238,380
       cycles, both bit-exact).
   * - C4
     - Accumulators handed over at a pass boundary. Context 0 is aborted in
       its fused pass after some wordlines have added their mirror terms,
       and context 1's next fused pass adds onto context 0's partial sums,
       so context 1's b, c and γ̂ are wrong.
     - major
     - The mirror accumulators, row sums, b and a are kept per context, and
       the first token of every pass loads each accumulator and row sum it
       touches instead of adding to it.
     - ``ctx_abort_sweep_cycles_job0`` and ``_job1``,
       ``ctx_abort_sweep_spread_job0`` and ``_job1`` (the other job
       bit-exact); unit run ``engine_16_k64_flush``; the column checker's
       per-context isolation assertions on every test.
   * - C5
     - L = 100, context 0 sweeping, context 1 filling. An antenna lands as
       context 0's 65-cycle c and Σ_y pass begins, so the build waits and
       smp_tready drops for about 29 cycles an antenna, and the stream runs
       at about 78% of one beat a clock for the whole fill.
     - medium
     - While a frame flows to a context, the arbiter grants the other
       context's pass only if it ends before the next build or scale pass
       may issue. Build and scale passes are never delayed. At L = 100 the
       sweeping context pauses for most of the fill. So that a source that
       holds a frame cannot stop the sweeping job as well, the builder
       releases the window after 16 silent cycles with no source pass owed,
       and smp_tready then waits for the pass in flight (at most W + 1
       cycles, one of them the port register's).
     - ``sample_ctx_second_frame_l16``, ``_l32``, ``_l64``, ``_l100`` and
       ``_l128`` (smp_tready never low inside the frame, the first beat
       waits at most one cycle, both jobs bit-exact);
       ``sample_ctx_hold_first_l16``, ``sample_ctx_hold_mid_frame_l16`` and
       ``_l32`` (the source holds the frame until the other job completes);
       ``sample_ctx_random_gap_l16`` and ``_l32`` (long random gaps, every
       wait within W cycles, bit-exact); the pass arbiter's proofs and the
       covariance builder's ``arbiter`` task, bounded (``make formal``).

Several signatures per user (release 1.2)
-----------------------------------------

Release 1.2 gives each user S signatures and decides its data value from
them in the list scan (interface chapter, section Users and signatures).
The plan of this change was reviewed before its RTL was written, with a
double-precision model of the default scenario. Its cases are rows D1 to
D3, in the form of the table above.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - The quality target as first planned took S = 4 with 10% of 512
       users active, about 51 active signatures against the default's 205.
       Over 100 trials the double-precision model missed none of 5,100
       active users and raised no false alarm among 46,100 inactive ones,
       so the target read 1.10 × 0 and could not judge a word length.
     - major
     - The scenario keeps the default load, about 205 active users of 512
       (each user active with probability 0.4), each
       sending the signature that its two random data bits pick, with the
       default channel and power model. A user counts as missed when it is
       not listed or is listed with the wrong data value. The figure is
       pooled over 100 trials and reported with the error counts of both
       models, and the double-precision model must make at least 100
       errors.
     - ``make roc`` (the joint equal-error figure at S = 4, with both
       models' error counts).
   * - D2
     - The plan added fields to every list entry, also at S = 1. A release
       1.1 host reading an S = 1 list would find set bits that it was told
       are zero, and a reader that assumed a narrower entry would be
       overrun.
     - medium
     - The entry stays 16 bytes, with the user index and the largest γ̂ in
       their release 1.1 places. At S = 1 every new field is zero, so the
       entry equals release 1.1's bit for bit. Specified in the interface
       chapter, section Memory formats.
     - ``sigs_s1_release_list`` and ``sample_sigs_s1_release_list`` (S = 1
       jobs bit-exact against release 1.1's expected list); the
       testbench's list region check on every test (every list write
       inside 16 bytes per user of the capacity, and no entry after the
       expected ones).
   * - D3
     - The plan had a user pick one of its signatures at random to avoid
       collisions, and read a count of two or more as another user's
       collision. Every signature belongs to one user only (u·S to
       u·S + S − 1), so no other user can send on it. A count of two or
       more comes only from leakage between non-orthogonal signatures. The
       review's model found 0 to 2 such users a job at a low threshold
       with 40% of the users active; the bit-accurate model's runs of the
       joint figure show about 4 a job at its equal-error threshold.
     - minor
     - The collision rationale is removed. A count of two or more, or a
       second largest γ̂ close to the largest, is specified as an uncertain
       data decision in the interface chapter, section Users and
       signatures.
     - ``sigs_two_above`` and ``sample_sigs_two_above`` (two of one user's
       signatures above the threshold, with the count and the second
       largest γ̂ checked against the model).

Cell-free combining (release 1.3)
---------------------------------

Release 1.3 lets one job detect its users from the covariances of up to four
access points (interface chapter, section Cell-free jobs, and datapath
chapter, section Cell-free combining). The plan was reviewed before its RTL
was written, with NumPy checks of the combined step, and its cases are rows
E1 to E5. Every covering test named below passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - A user whose β are all zero was to be skipped and never written. A
       job in the same context leaves γ̂ = 0.8 for user 5, above a
       threshold of 0.3. The next job is cell-free with user 5's cluster
       empty, and the list scan reports user 5 at 0.8 where the model has
       zero.
     - major
     - In sweep 1 the sequencer writes γ̂ = 0 for a user with an empty
       cluster, one write that counts as its visit, and skips it in later
       sweeps.
     - ``cellfree_empty_after_job``, ``cellfree_empty_random_init``; the
       sequencer's unit run (``tb_sequencer``) and its bounded
       ``cluster_k4`` task (``make formal``).
   * - E2
     - B was only in the AP table. A cell-free sample job of B = 2 with
       4,900-beat frames gets SLVERR on its table read and owes one frame or
       none. Its second frame goes to the next ordinary job of M = 49, whose
       tlast lands on beat 4,900, so that job completes OK on another AP's
       samples and every later job is one frame off.
     - major
     - B is in the descriptor's AP word. A job that passes its descriptor
       checks pushes B owner entries, any later failure owes exactly the
       frames not yet finished, and a job failing its descriptor checks owes
       the B frames it names.
     - ``sample_cellfree_bus_error_ap_table``,
       ``sample_cellfree_bus_error_beta``,
       ``sample_cellfree_param_ap_record``,
       ``sample_cellfree_param_descriptor``,
       ``sample_cellfree_abort_third_frame``; the stream unit run's
       ``frames`` step; the front end's checker and proof.
   * - E3
     - Context 0 runs a B = 4 job. An ordinary sample job fetched into
       context 1 waits for bank 3, but it has a context, so its frame is
       taken. The build passes then write into bank 3, the live Σ⁻¹ and
       Σ_y of the running job, or the frame is lost.
     - major
     - An owner entry is delivered only to a job that holds its banks, and
       smp_tready stays low until then.
     - ``sample_cellfree_bank_wait``; the stream unit run's ``frames``
       step (smp_tready low while the banks are held elsewhere);
       ``cellfree_wait_behind_b4`` and ``cellfree_wait_b3_behind_b2`` in the
       covariance top; the job controller's unit run
       ``job_ctrl_cell_free``.
   * - E4
     - Release 1.1 allowed the row sums and b accumulators to be kept per
       context. In a cell-free update one context issues F_1 and F_2 back
       to back, and F_2's first token loads the accumulators while F_1's
       finalize still needs them, so b_1 is lost.
     - medium
     - The b registers, mirror accumulators and row sums are kept per bank.
       The option of keeping them per context is withdrawn.
     - ``cellfree_bitexact_b2``, ``cellfree_bitexact_b3``,
       ``cellfree_bitexact_b4``, ``cellfree_perf_c2`` and
       ``cellfree_perf_c4``; the per-bank checks of the engine's context
       checker. The engine isolation proof is bounded to ordinary jobs and
       does not reach this case.
   * - E5
     - The update budget hid the last fused pass's drain and finalize under
       the next pass also at C = 1, where no pass follows, which gave 190
       cycles, below release 1.0's 203 for the same work.
     - minor
     - Recomputed as about 211, 320 and 580 cycles at C = 1, 2 and 4, all
       within 130·C + 95. The Σ⁻¹ access rule is stated per bank of the
       user's cluster.
     - ``cellfree_perf_c1``, ``cellfree_perf_c2``, ``cellfree_perf_c4``
       (cycles per update at L = 100) and ``cellfree_perf_access_l128``
       (accesses per bank).

Budgets rechecked
-----------------

The reviews recomputed and confirmed: 64 wordlines a pass at L = 100; the
1R1W Σ⁻¹ macro never reads and writes one wordline in the same cycle while
the read-to-write latency is below the pass length; the signature and Σ_y
fetch bandwidth; and Σ⁻¹ storage of 606,208 bits at full size, 50% of the
full matrix.

The review of the second context recomputed the steady-state pair of
updates at L = 100 as four passes of 64 or 65 tokens (258 cycles planned, 260
as built, against 270), with the drain and finalize of one context under the
other's fused pass and the q drain, scalar and h tail under its Σ_y pass. It
estimated two default sample jobs queued together at about 3.22 million
cycles against 3.45 million, and Σ⁻¹ at 50% of the full matrix per context
in one double-depth register-file set.

The review of cell-free combining estimated the default cell-free sample job
at about 3.96 million cycles against 4.50 million, and Σ⁻¹ of four banks at
2.42 Mbit in 296 fakeregfile_128x64 macros, 50% of the full matrix per bank.
The added scalar arithmetic is six pipelined multiplies, one reciprocal and
C pipelined divisions.
