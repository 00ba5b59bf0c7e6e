Design review
=============

The plan was reviewed before design work by readers who had no part in it.
They worked concrete cases through the plan and reported the faults they could
show. The first table holds those findings, the second the cases of a later
reading of the plan, and the third the review of two later changes. The next
two tables hold the review of the syndrome decoder block's plan and of its
specification, and the last one the redesign of its decoding graph for the
latency target. Each row gives the fix and the test or run that covers it.

Findings on the architecture
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Two pair maps such as (0,1),(4,5) and (0,4),(1,5) start CZs in the same
       beat and give identical beats, so the AWG cannot tell which couplers to
       drive.
     - high
     - Every slot carries the 3-bit CZ partner.
     - ``top_rb2_cross`` (maps (0,1),(4,5), then (0,4),(1,5)), with the
       scoreboard, the plant and the emitter's checker requiring both CZ
       slots to name each other; ``plant_identity``
   * - 2
     - With G folded into the random Clifford, G is never played and the
       interleaved decay equals the reference decay.
     - high
     - The algebra folds F = G C into the running product but sends C with an
       interleave flag, and the emitter plays C and then G.
     - ``top_irb_x90``; ``top_irb1_extra`` with ``analysis-fit_irb1`` (X90)
       and ``top_irb2_cz`` with ``analysis-fit_irb2`` (CZ), where the plant
       adds error on G only and the fit recovers it within 10%
   * - 3
     - A plant with one stabilizer per qubit cannot hold the entangled state
       of two-qubit RB, so noiseless two-qubit RB fails.
     - high
     - The plant keeps one stabilizer tableau over all eight qubits.
     - ``top_rb2_noise_free`` (every shot survives), ``top_rb2_decay`` with
       ``analysis-fit_decay2``, ``plant_identity``
   * - 4
     - With eight groups, one shot per block and a slow host, a shot passes
       the room check before the previous shot's records land, and records
       are dropped.
     - high
     - A reservation counter in FIFO beats; each shot reserves its worst case
       before it starts; the FIFO holds two worst-case bursts.
     - ``top_res_hold``, ``top_abort_full_fifo``, ``top_reserve_room``
   * - 5
     - At length 4,096 with 1-cycle pulses, or an identity interleaved gate
       expanded in a cycle of its own, the op queues drain and ops go out late.
     - high
     - Durations of 4 to 255 cycles with SLVERR outside; the interleaved gate
       expands in the cycle of its random Clifford.
     - ``top_irb_4096``, ``top_slverr``
   * - 6
     - Direct lane phasors need about 240 multipliers, and the demodulator
       alone passes 40,000 cells.
     - medium
     - Corrected count, lane rotation option, layout unit by unit with a
       reduced tone count.
     - ``make synth`` (cells per unit). ``make pnr`` lays out every unit at
       full size, the demodulator with all eight tones, so no reduced tone
       count was needed: the demodulator routes with its 8 macros, every net
       routed, no DRC violation and no negative slack at either corner
       (Layout, Results)
   * - 7
     - A 1,024 x 32 one-port memory is not among the ASAP7 macros.
     - medium
     - 256 x 128 rows holding four beats, a row prefetch in the demodulator,
       read-modify-write host writes while idle.
     - ``top_weights``, ``top_weights_window``, ``demod_weights``
   * - 8
     - The ADC stops in mid-window, the window never closes, and abort cannot
       finish the running shot.
     - high
     - The window closes on time whatever the ADC does; missing beats count as
       zero and mark the readout invalid; abort closes an open window at once.
     - ``top_adc_stop``, ``demod_gaps``, ``demod_abort``
   * - 9
     - Abort while the next job's first shot is already issued leaves that job
       without a job-end record or leaks its state into the next job.
     - high
     - Abort acts on shots: unstarted shots are flushed from the randomizer,
       the running products and the op queues; a job with no started shot
       counts as dropped.
     - ``top_abort``, ``top_abort_long_readout``
   * - 10
     - A push in the first cycle after reset starts a shot tens of cycles
       later on qubits that may still be excited.
     - medium
     - One holdoff timer: every shot waits the repetition or settle delay from
       the previous shot end, and a full repetition delay after reset.
     - ``top_holdoff_after_reset`` (a PUSH in the first cycle after reset is
       refused with DESC because the staging registers hold their reset
       values, and the first shot of a job pushed 2,000 cycles later starts
       no earlier than REP_DELAY after the release), ``top_reset``
   * - 11
     - Reset after the first beat of a two-beat record leaves the consumer
       with a record without TLAST.
     - medium
     - The consumer shares ``rst_n`` and discards a cut record; stated in the
       interface document.
     - ``top_reset``
   * - 12
     - An assignment job with one shot per block prepares only the ground
       state.
     - low
     - Each round plays its shots for every prepared state in turn.
     - ``top_assign``

Cases from the second reading
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 13
     - A missing ADC beat that stretches the window shifts every later beat's
       phase (by 540 degrees at FTW = 2^30), yet the readout counts as valid
       and drives the active reset.
     - high
     - The window is indexed by clock cycle from its start and never
       stretches. A missing beat integrates as zero and marks the readout
       invalid.
     - ``top_adc_gap_phase``, ``demod_gaps``
   * - 14
     - Jobs pushed while a shot runs have no result room reserved, so an
       abort with a stalled consumer overflows the FIFO with their job-end
       records.
     - high
     - A dropped job keeps its queue entry until its job-end record is
       written, that record waits for room, and no later shot starts before
       then.
     - ``top_abort_full_fifo``
   * - 15
     - A TREADY stall during the readout either moves the reset X180 past 40
       cycles or changes the number of NOP beats the model predicts.
     - medium
     - The reset beat is a packet of its own, presented a fixed number of
       cycles after the last window beat. No beats are sent between the MEAS
       beat and the reset beat, so the accepted sequence never depends on
       stalls.
     - ``top_stall_reset_beat``
   * - 16
     - After reset the holdoff runs with the default repetition delay, so a
       shot can start on unrelaxed qubits once the host programs a longer one.
     - high
     - The holdoff counts elapsed cycles and compares them with the delay
       register at the time a shot is ready to start.
     - ``top_holdoff_after_reset``

Review of the two-qubit emission and the assignment banks
---------------------------------------------------------

The two-qubit expansion and the reduction of the assignment banks from four
to two changed the plan, so the changed sections were read again by a reader
who had no part in them. Rows 17 to 20 are that reader's findings. Row 21 is
the case that sets the bank rule. The reader found no fault in the bank rule
after working aborts, dropped jobs, RB jobs between assignment jobs and a
stalled result stream through it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 17
     - An abort while a pair fills the next shot leaves that shot's ops in a
       qubit's decomposition, compaction or write stage with a pending
       virtual Z, so the next job starts with stale ops and unmatched CZs.
     - high
     - Every stage of the pair keeps only the kept shot's entries at a flush,
       and the pending Z survives only for the kept shot (specification,
       Gate emitter). The design already did this, and the plan now says so.
     - ``top_rb2_abort``, ``top_rb2_abort_random``,
       ``top_abort_random_rb2``
   * - 18
     - Returning a credit for every dropped Clifford at a flush, items
       already past the Clifford buffer included, gives the algebra more
       credits than buffer entries.
     - medium
     - Credits return only for entries dropped from the Clifford buffer. The
       design already did this, and the emitter's checker bounds the
       buffered and owed Cliffords by the buffer depth (EMIT_IN_DEPTH at the
       top).
     - ``top_rb2_abort``, ``top_abort_sweep_rb2``, emitter checker
   * - 19
     - With a one-sided interleaved gate, one qubit's queue and item FIFO
       fill while the other has fewer than 16 ops, so the shot never starts.
       The chance is about 1e-16 per fill, but a seed that hits it hangs on
       every run.
     - low
     - A pair qubit also counts as ready while the pair waits for item room
       on the other qubit (specification, Shot start and Gate emitter).
     - ``emit_late_op``, where the emitter runs with 2-item FIFOs and a
       one-sided gate, shots start on the rule (the test fails without such a
       start), and every beat and the late-op count are checked against the
       Late ops rule. At full size ``top_rb2_ilv_one_sided`` plays the
       one-sided gate but does not reach the rule.
   * - 20
     - The op expansion rule, read literally, puts the pending virtual Z on a
       CZ slot, where the emission rule and the design put it on the next
       op that is not a CZ.
     - low
     - Op expansion now says that a CZ carries virtual Z 0 and leaves the
       pending Z unchanged.
     - every RB2 test (the scoreboard compares every beat with the model)
   * - 21
     - With the shortest delays, one ASSIGN2 job on four pairs and then
       one-shot ASSIGN1 jobs, a third assignment job counts its readouts
       before the first one's records are out, so two banks are not enough
       without a rule.
     - high
     - The sequencer fetches an assignment job to run only while fewer than
       two are held (specification, Statistics).
     - ``top_assign_banks`` (the variants with one group behind the first
       job reach the case), ``top_plan_assign_third`` (a third job with
       eight groups held at fetch), the sequencer's and the statistics'
       checkers

Syndrome decoder block
----------------------

The plan of ``jrb_qec`` was read before design work by a reviewer who had no
part in it, hunting faults in ordinary operation, at limits and errors, and
against the budgets. Rows Q1 to Q5 are the faults found. Each test named runs
at D = 3 and D = 5 (suffixes ``_d3`` and ``_d5``) unless a suffix is given.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - A Z memory at D = 5 from round 100 to a FINAL PERFECT beat at round 115
       that carries only the Z type leaves the X frontier at 115, so the data
       measures stamped 116 wait for the next stream's first X window.
     - high
     - The front end reports every round that gives a type no layer, the
       frontier passes such rounds once every earlier layer is committed, and
       a stream's end puts an end mark on its type's last layer.
     - ``qec_q1_one_type`` (a Z and an X memory, each closed by a one-type
       PERFECT beat, alone and back to back, final outcomes within the latency
       target)
   * - Q2
     - At D = 7 the 49 data measures are forwarded before their outcomes make
       the PERFECT beat, and an outcome queue of 32 stalls the readout at the
       33rd outcome (deadlock) or loses 17 outcomes.
     - medium
     - The flip and outcome queues hold 64 entries, as many as the op queue.
     - ``qec_q2_pending_d7`` (PERFECT beat sent only after all 49 outcomes
       were accepted), ``qec_q2_pending`` (64 measures pending)
   * - Q3
     - At p = 1% a correct decode sometimes leaves a logical residual, so the
       corrected data outcomes differ from the intended circuit on correct RTL.
     - medium
     - The plant applies the committed corrections to its true errors,
       requires equality where the residual is a stabilizer and counts a
       logical failure otherwise.
     - ``qec_q3_noisy``, ``qec_zmem_p1``; directed correctable cases in
       ``qec_zmem_p0`` and ``qec_frame_ops`` keep the plain equality
   * - Q4
     - A measure of q40 is forwarded, a clear follows and a measure of q41 is
       forwarded. The late outcome of q40 pairs with the flip of q41.
     - high
     - At a clear the reserved slots without outcomes load a discard counter,
       and that many outcomes are dropped first and counted apart.
     - ``qec_clear_traffic``, ``qec_meas_smoke``
   * - Q5
     - A late measure stamped 38 behind a waiting measure stamped 41 executes
       at once, so its flip enters the queue first and the outcomes swap.
     - medium
     - Both pointers take ops in arrival order, slots are reserved at forward
       time and filled by the frame pointer, and a stamp below its
       predecessor's takes that stamp.
     - ``qec_q5_order``

Review of the decoder block's specification
--------------------------------------------

The specification was then read by another reviewer who had no part in it and
saw only the requirements and the two documents. Rows S1 to S8 are the faults
that reviewer could show.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A T stamped after the frontier, queued ahead of the final data
       measures, holds the forward pointer until the frontier passes it, which
       needs the PERFECT beat that those measures' outcomes make (deadlock).
       Forty waiting ops ahead of them do the same through the op queue.
     - high
     - The specification states the rule on the op stream: no such rotation
       and room for all D*D final measures ahead of the FINAL beat.
     - none, the rule binds the op source. Without it the block stalls until a
       clear, which ``qec_clear_traffic`` exercises.
   * - S2
     - An op waits on the frontier of a type that gets a layer only every few
       rounds. Rows of the other type pile up behind the op, its queue and
       ring fill, and the syndrome stream stalls before the slow type can
       commit.
     - high
     - The specification states the rule: while ops wait, both types keep
       getting layers, as every memory experiment gives.
     - none, the rule binds the syndrome source. Every top-level test keeps
       it.
   * - S3
     - The latency target of 1,665 cycles at D = 5 does not follow from the
       window bound when a normal window is still running at the FINAL beat.
     - high
     - The specification first derived about 2,100 cycles for any input and
       kept the target as a known issue. The decoding graph was then
       redesigned (row G1).
     - ``qec_latency_d5``, ``qec_q1_one_type`` measure the latency
   * - S4
     - With ops idle for 2^31 rounds, an op's stamp reads as before the stale
       previous stamp, takes it and waits 2^31 rounds.
     - high
     - A previous stamp that the rounds have passed no longer binds.
     - ``qec_frame_smoke`` (passed previous stamp, serial wrap),
       ``qec_err_stamp``
   * - S5
     - "The frame pointer has no op to execute" could ignore an op not yet
       passed by the forward pointer, and a row would then be applied ahead
       of an op stamped before it.
     - medium
     - The oldest op not yet executed counts whether or not it was forwarded.
     - ``qec_frame_smoke``, ``qec_frame_ops``, ``qec_backpressure``
   * - S6
     - A late op and a queued row of an earlier round meet at the frame
       pointer, and the specification gave no order.
     - medium
     - The order is stated to be free, and the frame is not exact for a late
       op.
     - ``qec_err_late``, ``qec_q5_order`` (qubits that no correction touches)
   * - S7
     - "An outcome in the cycle a slot is reserved pairs with that slot"
       contradicts in-order pairing when an older slot waits.
     - medium
     - The slot counts as reserved for the outcome, and outcomes pair in
       order.
     - ``qec_meet_raw_first``
   * - S8
     - AWREADY stays high after an address without its data, so a second
       address would be taken.
     - medium
     - AWREADY and WREADY also wait for a held half of a write.
     - ``qec_regs``

Decoding graph at two steps a cycle
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - At D = 5 a normal window is still running at the FINAL beat. At one
       relaxation step a cycle its rest (up to 1,136 cycles) and the last
       window of D + 1 rows (up to 889 cycles) put the derived latency from
       the FINAL beat to the last corrected outcome at about 2,100 cycles,
       above the target of 1,665.
     - high
     - The graph runs two relaxation steps a cycle, with stability judged on
       the cycle's first step. The specification's Window time section
       derives at most 901 cycles at the stated rate and 1,545 for any beat
       timing (921 and 1,998 after rows G2 and G3).
     - ``make run-qec_latency_d5``, the directed deep-window latency test
       (a normal window still running at the FINAL beat, then the deepest
       last window); ``qec_graph_*`` and ``qec_dec_*`` keep every window
       bit-exact with the model
   * - G2
     - At D = 5 with beats a cycle apart, a stream of 10 X layers whose normal
       window runs is closed by a FINAL beat that carries only Z, and five
       one-round X streams follow. The X windows run as 10 rows, 5, 1, 1, 1,
       1 and 1, a bound of 1,625 cycles against the 1,545 derived, because
       the case list missed chains of three or more windows.
     - medium
     - The specification bounds the whole ring instead of listing cases.
       Every window adds 1 + T, the layers ahead of the FINAL beat's last
       window are at most W + C + 1 (one record waits in the front end behind
       a full ring), and the largest chain depends on D. The bound for any
       input is 284, 1,998 and 7,956 cycles at D = 3, 5 and 7. The target of
       1,665 at D = 5 is counted at the stated rate (921 cycles, row G3) and
       is not shown for beats faster than that rate. The section describes
       the chain as a directed case.
     - ``make run-qec_latency_d5``, the directed chain case (the deepest
       known pattern closed by a FINAL beat with Z alone, then five one-round
       X streams, beats a cycle apart)
   * - G3
     - At D = 5 and the stated rate, a normal window is chosen at A_W + 2 and
       a beat with FIRST, FINAL and PERFECT comes at A_W + 333. The open
       stream's last window of 5 rows and the new stream's one-row window
       follow the normal window, and the last outcome comes by A + 921,
       above the 901 of the table, which assumed the decoder idle or running
       one normal window.
     - low
     - The stated-rate table of the specification lists the windows that one
       closing record can add, including this case and a one-round stream a
       beat after it (681). The bound is 921 cycles at D = 5 and 121 at
       D = 3.
     - ``make run-qec_latency_d5``, the FIRST, FINAL and PERFECT beat at the
       stated rate
   * - G4
     - An op stamped r waits on the Z frontier while Z decodes an earlier
       stream, and one-round streams follow whose beats carry only X. Their X
       rows wait behind the op until the correction queue and the ring are
       full and the syndrome stream stalls, although the rule on the op
       stream exempted the final beat and so claimed this could not happen.
     - low
     - The rule no longer exempts streams of one round, says that the stall
       then lasts until the earlier windows end, and says that the latency
       bounds hold only for inputs in which no op ahead of the final
       measures waits in this way. The latency section cites the rule and
       states its measurement conditions.
     - the rule on the op stream under Pauli frame unit. ``qec_plan_corrq``
       keeps the stall it describes, and every other top-level test keeps
       the rule
