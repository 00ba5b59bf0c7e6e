Design review
=============

The plan was reviewed before design work by readers who had no part in it.
They worked concrete cases through the plan and reported the faults they could
show. The first table holds those findings, the second the cases of a later
reading of the plan, and the third the review of two later changes. Each row
gives the fix and the test or run that covers it.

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
       count was needed: the demodulator routes at 208,243 cells and its 8
       macros with +22.1 ps of setup slack at the slow corner and +3.5 ps of
       hold slack at the fast one, with every net routed and no DRC
       violation (Layout, Results)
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
