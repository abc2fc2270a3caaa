Kladno-LDPC design review
=========================

The architecture plan was reviewed twice before design, by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. The table keeps each fault, the fix that
is now in the design, and the test or run that covers it. Where no test
covers a fault yet, the last column says so.

The later change that gated the register banks, kept one copy of each lane
and frontend table and let jobs pass a busy unit at dispatch was reviewed the
same way, by one reviewer with the requirements and the changed architecture.
Its rows are G1 to G7. Where a reported fault turned out to be a gap in the
document rather than in the design, the fix column says so.

The release change built the lane table banks per lane pair and the two
combine table copies that the requirements name, and gave each ring a record
store so that finished jobs no longer hold job entries. It was reviewed the
same way, by one reviewer with the requirements and the changed architecture
only. Its rows are C1 to C11, and it also closes G4 and G7.

The wide-field change (GF(32) and GF(64) on a build with 6-bit messages, and
the split of every phase image into a check-node set and a variable-node set
with their own banks) was reviewed twice. The plan's review gave rows W1 to
W8. The changed architecture then had one more reviewer with the
requirements and the changed architecture only, whose rows are X1 to X16.

The layered schedule was planned with a review of its own, whose rows are L1
to L4. The specification of the layered schedule as built then had one more
reviewer with the requirements and the changed specification only, whose
rows are L5 to L9. That reviewer also named five places where two readers
could build different things, and each is now settled in the specification
(rows L10 to L14).

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A LOAD_PROFILE and a later DECODE on the same slot deadlock when the
       decode waits inside the pipeline for the load, and the load waits for
       every user of the slot.
     - high
     - Loads are ordered by acceptance with a load-pending flag. A load waits
       only for earlier jobs on its slot, and later jobs on the slot are held
       at dispatch, outside the pipeline.
     - Top-level ``top_profile_order`` (a load between decodes of one slot, held jobs across two rings, an invalid slot, a refused image) and the unit test ``regs_jobq_flow``.
   * - R2
     - A slot is reloaded between two jobs and the frontend or a lane bank
       reuses the old tables, or copies a slot that is being rewritten.
     - high
     - Every table copy is tagged with slot and generation and dropped when
       its slot becomes busy. No copy starts from an invalid or busy slot.
     - ``top_profile_order`` reloads a slot with other tables between two decodes. ``lane_tbl_banks`` and ``frontend_fill`` drop tags on a busy slot and reload after a new generation. ``top_generation_wrap`` loads another profile into a slot sixteen times, once for every value of its generation count, and checks the decodes after them against the model. The profile store and lane table checkers assert that no copy starts from a busy slot.
   * - R3
     - Two symbols of one frontend group land in one bank at a shortening gap
       or a buffer wrap, and a write is lost. A symbol recurs inside the
       combine latency.
     - high
     - The frontend splits a group over as many cycles as its fullest bank
       needs and forwards values still in the pipeline.
     - ``frontend_fill`` and ``top_rate_match`` (S and P mod 16 of 13, 14 and 15, K0 near the end, E much larger than T). The frontend checker asserts one write per bank and cycle and combining in transmission order.
   * - R4
     - A completion write error on one ring with later jobs of that ring in
       flight either loses records or stalls every ring.
     - medium
     - The producer index advances only over written records. The ring
       halts, later records of that ring are dropped and counted, and other
       rings go on.
     - ``top_errors`` (completion write error with jobs of two rings in flight), ``top_halts`` (a record write error while the ring's next descriptor is fetched, whose job is accepted and its record dropped and counted) and ``regs_jobq_flow`` (drop count and first cookie).
   * - R5
     - A reset of the block alone in the middle of a write burst leaves the
       interconnect waiting for W beats.
     - medium
     - The interconnect and memory must be reset with the block, or the
       block must first reach IDLE through HALT.
     - ``top_errors`` (HALT, IDLE, then a reset of the block alone; clearing HALT resumes), ``top_registers`` (reset in mid-traffic with the memory reset too, an access in the first cycle after reset) and ``dma_axi`` (HALT drains every burst).
   * - R6
     - A row group of high degree followed by one of lower degree makes a
       two-group check-node lane hold three groups.
     - high
     - The controller inserts d - d' bubbles where the degree drops, and the
       table designer orders rows and columns by non-decreasing degree.
     - ``top_degree_drop`` (rows of degree 12 then 4, columns of degree 3 then 2) and ``iter_ctl_sequence`` (exact bubble counts). The lane checkers assert that a lane never holds more than two nodes.
   * - R7
     - The lane tables need combinational read ports, which no SRAM macro
       has, and they are most of the block's area.
     - high
     - A flop-table wrapper exempt from macro mapping, with the bank select
       at the stored bits. Full-size synthesis, layout at a reduced build.
     - ``make synth`` at full size on the release RTL (commit af7e837):
       1,666,549 cells, 659,843 of them flops, 482,689 of those in the lane
       table copies (60,299 in each of the eight), 18,501 clock gates and 28
       SRAM macros. The layout estimate meets 2.60 ns at the slow corner by
       225 ps, and ideal clocks with wires by fan-out alone by 48.1 ps.
       ``make netlist`` replays a profile load and a decode on the reduced
       build's synthesized netlist with every known output equal over 2,594
       clocks, and starts it from x with every control output known for
       4,000 clocks. ``make pnr`` routes the reduced build (714,962 cells,
       56,774 hold buffers) with no router violation and setup met at both
       corners, and misses hold at BC by 3.95 ps on four SRAM data pins
       (README known issues). The layout of commit d51f242, before the job
       queue's record store, met every figure.
   * - R8
     - Counting both lane kinds together, or counting the detection pass and
       the final check, breaks the 5% activity limit.
     - high
     - Activity is counted per lane kind from the datapath enables, with the
       syndrome accumulators apart, and checked at the default profile.
     - ``top_targets`` reads the activity counters at the default profile:
       1.022 (check node) and 1.009 (variable node) times edges times
       iterations. ``top_targets_l32`` checks the same bound at 160 cycles a
       pass (1.044).
   * - R9
     - Loading phases that are never used exposes a table load at every job
       boundary.
     - medium
     - A bank is loaded only for a phase needed next. Back-to-back jobs of
       one profile need no load in steady state.
     - ``top_targets`` (no table load in steady state), ``top_phase_switch`` (a switch on the last iteration while the next job's first phase loads) and ``iter_ctl_sequence``.
   * - R10
     - Two table lookups in series in one pipeline stage do not fit the
       2.6 ns clock.
     - medium
     - At most one lookup per stage outside the one-cycle chain loops.
     - ``make synth`` on 9fc95b0: every lane path meets 2.60 ns at the slow corner with ideal clocks, since the 50 worst endpoints are 13 output CRC registers and 37 encoder buffer writes (+108 ps and up). The latest path of the layout estimate ends at a variable-node lane register with 71 ps to spare. The chain loops were not timed apart in that run.
   * - R11
     - At 6-bit messages a phase image is 402 words, so the table store and
       the load time grow.
     - low
     - Store size and load time scale with the message width in test builds.
     - The 6-bit unit builds (``cnp_random_l16_m6``, ``lane_tbl_banks_l16_m6``, ``vnp_random_l16_m6``, ``profile_tbl_load_l32``) pass. The README gives the store size per message width.
   * - S1
     - A decode accepted before a pending load of its slot reaches a phase
       switch and cannot load its next phase while the load waits for it.
     - high
     - A load that is pending but has not started blocks nothing. Table
       copies are refused only while the slot is being rewritten.
     - ``iter_ctl_sequence`` runs the case: a job loads its next phase while a load of its slot is pending.
   * - S2
     - Two back-to-back HARQ transmissions of one codeword: the second job
       reads the HARQ buffer before the first job's writes have landed.
     - high
     - A job's HARQ read waits for the write responses of every earlier HARQ
       write. The specification states this order.
     - ``frontend_fill`` and ``top_rate_match`` run three back-to-back HARQ transmissions of one codeword. The frontend checker asserts the read-after-write order.
   * - S3
     - Two loads queued for one slot with decodes between them cannot be
       ordered by a single load-pending flag.
     - high
     - A LOAD_PROFILE is not accepted while its slot has a load pending or a
       held job.
     - ``regs_jobq_flow`` (a ring waits at a blocked load while another ring goes on) and ``top_profile_order`` (held jobs across two rings).
   * - S4
     - HALT reports IDLE while a running decode will still issue its result
       write, so a reset after IDLE can cut a burst.
     - high
     - HALT also stops new AR and AW requests in the DMA. IDLE means that no
       burst is outstanding and none can start.
     - ``dma_axi`` (no AR or AW while HALT is set, IDLE after the last response) and ``top_errors`` (HALT until IDLE, then a reset alone).
   * - S5
     - Legal rate matching puts three or four symbols of one group in one
       bank (a tiny circular buffer), which a split into two cycles cannot
       serve.
     - high
     - A group is split over as many cycles as its fullest bank needs, up to
       four, in transmission order.
     - ``frontend_fill`` and ``top_rate_match`` run S = 1007, P = 1023, K0 = 16 (three symbols of a group in bank 0) and T = 1.
   * - G1
     - Ring 0 holds LOAD_PROFILE slot 2 (running), LOAD_PROFILE slot 1
       (waiting for the busy profile unit) and DECODE slot 1. The decoder is
       free, so the decode would be launched on the old slot-1 tables, and
       the load would later rewrite the slot under it.
     - high
     - None needed in the design, the document lacked the rule. A
       LOAD_PROFILE is ready from its acceptance, so its slot's load-pending
       flag is set from then on, and every later job on that slot is held at
       dispatch until the load completes. The architecture states this now.
     - ``top_dispatch`` (``decode_behind_queued_loads``, on one ring and
       across two rings, with a check that the old tables would give another
       result).
   * - G2
     - A ring streams decodes on slot 1 while another ring's LOAD_PROFILE of
       slot 1 is dropped at every fetch, so that ring starves.
     - medium
     - None needed. A load is dropped only while its slot has a load pending
       or a held job. A stream of decodes with no load pending holds nothing,
       so the load is accepted and waits only for the decodes accepted before
       it.
     - Reasoned from the dispatch rules. ``regs_jobq_flow`` and
       ``top_profile_order`` cover the drop while a load is pending, not a
       stream of decodes.
   * - G3
     - A short code (Z = 16) stops on a zero syndrome, or is aborted, a few
       cycles into the broadcast of its next phase. The broadcast runs on
       after the queue is empty and breaks the 16-cycle quiescing rule.
     - medium
     - The top-level quiescing checker is bound in every top-level test, so
       a broadcast that outlives its job fails the run.
     - ``top_quiesce`` (``quiet_after_stop_in_table_load``: early stops and
       aborts with a new phase every iteration) passes with the checker. The
       exact cycle of a stop within a load is reached through the phase
       timing and not confirmed at the ports.
   * - G4
     - A ring holds a long decode and three encodes. The encodes finish, but
       their records wait for the decode to keep ring order, so all four
       entries stay taken and no ring fetches for the length of the decode.
     - high
     - A finished job's record moves into its ring's record store of four
       records and frees its entry. At most four jobs are active over all
       rings and at most four are in flight on one ring, so waiting records
       never keep another ring from being fetched.
     - ``top_ring_priority_waits`` (the ring 3 case at the top level),
       ``regs_jobq_flow`` and the ``regs_jobq_order`` proof.
   * - G5
     - The gating text says that no gated bank is reset, but the ring set-up
       registers of the job queue have reset values.
     - low
     - Document fixed: the job queue's set-up registers and dropped-cookie
       registers open their gates in reset, the datapath banks are not reset.
     - Reading of ``doc/architecture.rst``.
   * - G6
     - The gate count of the 8-lane build cannot be reproduced from the
       document.
     - low
     - Document fixed: the figure belongs to the 8-lane build with 2,048
       edges and was counted by ``make elab``'s elaboration of that build.
     - ``make elab`` (default build) and the elaboration of ``rtl/build_l8.f``.
   * - G7
     - The requirements ask for dual-port ping-pong table banks per lane
       pair and for two dual-port copies of the combine table. The design
       keeps one copy of each table with a read port per lane (per symbol in
       the frontend).
     - medium
     - Built as the requirements say: one copy of the two banks per lane
       pair (``kl_lane_tbl_pair``) with two read ports per table, six on
       CN_CONV, and two combine table copies with two read ports each. The
       copies carry an attribute that keeps synthesis from merging them.
     - ``lane_tbl_banks`` reads every entry through every port of every
       pair, ``frontend_fill`` and ``top_rate_match`` combine through both
       copies, and ``make synth`` reports the lane table flops of every
       copy.
   * - C1
     - Ring 3 has a long decode on slot 0 and a finished encode on slot 1
       whose record waits. Ring 0's LOAD_PROFILE on slot 1 waits for that
       encode, because it is still in flight, and ring 0's held decodes fill
       the entries.
     - medium
     - A load waits only for earlier jobs on its slot that are still active.
       A record waiting for ring order does not hold it back.
     - ``top_ring_priority_waits`` (a load behind a waiting record).
   * - C2
     - The gate, flop and cell budgets were not recomputed for the copies.
       Each pair copy has its own gates, and the table flops grow about
       eight times.
     - medium
     - Recounted by elaboration and synthesis of the release RTL, in the
       README's results and the gated-banks table.
     - ``make elab`` and ``make synth``.
   * - C3
     - The record store is missing from the job queue's gated-bank table.
     - low
     - Document fixed, with the store's gates counted.
     - Reading of ``doc/architecture.rst`` and ``make elab``.
   * - C4
     - The limit of four jobs in flight per ring does not say when a job
       stops counting. If it stops when the entry is freed, a fifth job
       reuses a store slot and overwrites a waiting record.
     - low
     - Document fixed: a job is in flight until its record is written or
       dropped, and the limit, ``RING_STATUS``, ``STATUS.BUSY`` and the lock
       of the ring registers all use that count.
     - ``top_ring_priority_waits`` (a ring with four jobs in flight),
       ``regs_jobq_flow`` and the ``regs_jobq_order`` proof.
   * - C5
     - If the acceptance count advances on a dropped fetch or is reset on a
       ring enable, a store slot is skipped or shared and the ring hangs or
       loses a record.
     - low
     - Document fixed: the count advances only on acceptance and is never
       reset while the ring has a job in flight.
     - ``regs_jobq_flow`` and the ``regs_jobq_order`` proof.
   * - C6
     - The ``ABORTED`` override is not defined for a record already in the
       store or for a completion in the cycle of the abort.
     - low
     - Document fixed: every record built while the ring's ``ABORTING`` flag
       is set says ``ABORTED``, and the flag stays set until the last job in
       flight at the abort has its record.
     - ``regs_jobq_flow`` (abort with records in the store),
       ``top_record_race``.
   * - C7
     - An aborted LOAD_PROFILE that had not started might leave its slot's
       load-pending flag set, holding the slot's jobs forever.
     - low
     - None needed: the interface already specifies that a load aborted
       before it starts leaves the slot as it was and releases its held
       jobs.
     - ``top_errors`` (``abort_profile_load``).
   * - C8
     - The record writer could wait for room in a full completion ring and
       stop the records of every ring, and a record write error with
       records in the store is not specified.
     - low
     - Document fixed: the room required at each fetch covers every job in
       flight, so a record never waits for room. After a write error the
       store's records are dropped and counted.
     - ``regs_jobq_flow`` (a record write error with records in the store),
       ``top_halts``.
   * - C9
     - Ring idle, ``STATUS.BUSY`` and the lock of the ring registers might
       ignore records waiting in the store, so software could move the
       completion ring under them.
     - low
     - Document fixed, as in C4.
     - ``top_ring_priority_waits`` (busy and lock while records wait).
   * - C10
     - The tag of a loaded lane bank and a cancel are not timed against the
       copy register, so a tag could become valid a cycle before the last
       word lands, or a cancelled word could land late.
     - low
     - Document fixed: index, bank and valid travel through the copy
       register, a cancel clears the valid, and a tag becomes valid only
       after the last word is written in every copy.
     - ``lane_tbl_banks`` and the ``lane_tbl_banks`` proof.
   * - C11
     - A sentence placed the computation of T in the record writer.
     - low
     - Document fixed.
     - Reading of ``doc/architecture.rst``.
   * - W1
     - A GF(64) image of 576 words loaded a pass ahead starts in the check-node
       pass before the switch. If that pass finds a zero syndrome the job ends,
       the loaded phase is never used and the bank that held phase 1 is
       overwritten, so the next job reloads it. The same holds at Z = 16 at the
       default build.
     - high
     - The image is split into a check-node set and a variable-node set, each
       with two banks and tags, in every build. The check-node set of the next
       phase loads in the variable-node pass before the switch and the
       variable-node set in the new phase's first check-node pass, so no set is
       loaded for a phase the job does not enter. A pass whose set is not
       loaded waits.
     - ``top_targets`` (loads per job in steady state),
       ``top_wide_fields_phase_switch_m6``, ``top_wide_tables_converge_m6``,
       ``lane_tbl_banks`` and its proof.
   * - W2
     - A Z = 16 GF(64) job converges in the first check-node pass of its new
       phase while the variable-node set loads. Nothing stops the load, so the
       table store and lane banks run about 300 cycles after the queue is
       empty, and the next job's first load queues behind it.
     - high
     - A set load that no job in the decoder needs any longer is cancelled and
       its tag cleared.
     - ``top_wide_tables_converge_m6`` with the quiescing checker bound, and
       the next job on another profile checked against the model.
   * - W3
     - A GF(64) decode with HARQ input needs 96 bits of samples and 24 of HARQ
       a cycle beside the other readers, so four symbols a cycle cannot hold.
     - high
     - At m = 5 and 6 the frontend runs at the rate the read channel leaves,
       and the fill still overlaps the previous decode (see X10 for the
       figure).
     - ``top_wide_fields_harq_m6`` (third transmission with image and
       information reads requested between its first and last sample reads,
       and the R channel paused 70% of cycles).
   * - W4
     - A GF(64) profile offered to the default build could leave the slot's old
       contents usable or answer PROFILE_INVALID, depending on DMA timing.
     - medium
     - A refused load leaves the slot answering PROFILE_INVALID until a later
       load of it succeeds.
     - ``top_wide_refusals`` on every shipped build (each GF(32) and GF(64)
       image loaded over a valid slot and refused, jobs answered
       PROFILE_INVALID, then a good load and decode).
   * - W5
     - A GF(16) profile made for the default build passes every check on the
       wide-field build, most of its image is padding there, and the decision
       table gives zero decisions with a zero syndrome, so the job reports OK
       with wrong data.
     - medium
     - The profile header names the message width and field limit of its
       tables, and the loader refuses a mismatch.
     - ``top_wide_refusals`` on every shipped build
       (``foreign_layout_refused``).
   * - W6
     - galois builds GF(64) on its own default polynomial, so a checker built
       the default way rejects correct codewords.
     - low
     - Every model and test passes the polynomial explicitly.
     - ``model_selftest`` (known answers of GF(32) and GF(64)),
       ``common_gf``, and every wide-field test, which checks each encoder
       output with galois.
   * - W7
     - The wide-field build's lane tables come to several million cells, so no
       reduced size of it can be laid out.
     - low
     - The wide-field build is synthesized and timed, not laid out, and the
       README says so.
     - ``make synth-wide``, which synthesizes the wide-field build unit by
       unit, because the whole build needs more memory than the machine has.
   * - W8
     - Figures elsewhere in the plan were left at 402 words, 256 KB and 4-bit
       decisions and labels.
     - low
     - Updated.
     - None needed.
   * - X1
     - A DECODE and then a LOAD_PROFILE on the same slot: the decode's first
       pass wants its check-node set, and a rule that no set loads from a slot
       with a load pending blocks it, while the load waits for the decode.
     - high
     - Document fixed: a set load is held back only while its slot is invalid
       or being rewritten (``prof_busy``), as the RTL already did. The load-
       pending flag only holds later jobs at dispatch.
     - ``top_profile_order`` (a load between decodes of one slot), on the
       wide-field build ``top_profile_order_reload_m6``.
   * - X2
     - An abort of the current job's ring cancels the check-node set load of
       its next phase. Nothing says what the decoder does with the aborted job,
       and no rule loads the set again, so a job that ran on would wait
       forever.
     - high
     - Document fixed: an abort ends the aborted ring's job at the end of its
       running pass, or at once while it waits for a set, and a pass whose set
       is not in a bank always wants it.
     - ``top_wide_tables_abort_m6`` (the cancelled load is not counted),
       ``top_errors`` (``abort_in_flight``).
   * - X3
     - A LOAD_PROFILE fails with held decodes behind it, and the decodes would
       wait forever for sets from an invalid slot.
     - medium
     - None needed: held jobs are checked again at dispatch when the load fails
       and complete with PROFILE_INVALID, so they never reach the decoder.
     - ``top_profile_order`` (refused image with held jobs), on the
       wide-field build ``top_profile_order_refused_m6``.
   * - X4
     - The rule that skips a load when a bank already holds the set was given
       for a job's first pass only, so back-to-back jobs of one profile would
       reload their variable-node set every job.
     - medium
     - Document fixed: every rule only wants a set, and a set is loaded only
       when no bank of its kind holds it or is loading it.
     - ``top_targets`` (``steady_state_table_loads``) and
       ``top_targets_loads_m6``.
   * - X5
     - The idle bank, the cycle at which a select moves and the next job were
       not defined, so a preload for the next job could overwrite the set of
       the current job's last phase before its first pass.
     - medium
     - Document fixed: the idle bank is the one the current job no longer
       needs, a bank still needed is never a load target, the select moves at
       the first step of the pass that needs it, and the next job is the one
       the frontend has handed over.
     - ``top_wide_fields_phase_switch_m6``, ``lane_tbl_banks``.
   * - X6
     - At a switch on the last iteration the variable-node set of the new phase
       and the next job's check-node set are both wanted, and with no order the
       next job's 288-word load can delay the current job's pass.
     - medium
     - Document fixed: the current job's next pass goes first, then the next
       job's check-node set and then its variable-node set, and a request
       blocked on its slot holds nothing.
     - ``top_wide_fields_phase_switch_m6`` (results, and ``TABLE_LOADS``
       against the load rules). The order of the loads is not seen at the
       ports.
   * - X7
     - A next job whose fill ended in an error would still get its tables
       preloaded, which loads sets that are never read.
     - low
     - Document fixed: a next job with an error status or from an aborting ring
       wants nothing, as ``kl_iter_ctl`` already built it.
     - ``top_review_error_next_job`` and ``top_review_error_next_job_m6``
       (a sample read error, a HARQ read error and an abort during the
       fill).
   * - X8
     - An abort of one ring cancels a load that the next job, of another ring,
       needs too, so it loads again.
     - low
     - Fixed in ``kl_iter_ctl`` and the document: an abort cancels a load only
       when the next job does not need the same set, as at a job's end.
     - ``top_review_abort_keeps_load_m6`` (an abort late in the check-node
       and in the variable-node set load) and ``top_review_abort_keeps_load``
       (the variable-node set load). ``top_wide_tables_abort_m6`` covers
       aborts of the ring that the load serves and of another ring.
   * - X9
     - The fit of a 288-word set in a pass ignored the load's own five cycles,
       and the text understated how often a GF(64) load is longer than a pass.
     - low
     - Document fixed: a set load takes about 295 cycles and fits in a pass of
       295 steps or more.
     - None needed.
   * - X10
     - The plan's figure of about three symbols a cycle at m = 6 with HARQ
       input does not follow from its own rules, because a job's HARQ read
       comes before its samples.
     - low
     - Document fixed: the fill runs at the rate the read channel leaves beside
       the other readers, with no figure claimed.
     - ``top_wide_fields_harq_m6``, and ``top_review_fill_rate_m6``, which
       reports the fill of a GF(64) job posted alone: 2.97 to 5.31 symbols a
       cycle without HARQ input and 2.47 to 3.91 with it, the upper figure
       taken to the last sample beat, which the read buffer now takes ahead
       of use (4.03 and 3.17 before the read fetch units).
   * - X11
     - Four frontend images of 198 words do not fit the default build's
       640-word frontend store.
     - low
     - Document fixed: the frontend store holds four images of the build's
       size, 4 x 198 words on the wide-field build.
     - ``profile_tbl_load_m6``, ``top_wide_fields_two_fields_m6`` (two
       slots) and ``top_review_four_gf64_slots_m6`` (four GF(64) slots, then
       one of them loaded again with GF(4)).
   * - X12
     - A build with ``GF_M_MAX`` of 5 or 7 would elaborate, and at 7 the loader
       would accept m = 7 with no reduction for it.
     - low
     - Fixed: ``kl_top`` stops elaboration for any pair but ``GF_M_MAX`` = 4,
       or 6 with ``MSG_W`` = 6.
     - ``make lint`` (``lint-stop``, which expects the stop for
       ``GF_M_MAX`` = 5, 6 and 7 on the default build and 5 and 7 on the
       wide-field build).
   * - X13
     - The cancel had no bound in cycles, and whether a cancelled load counts
       in ``TABLE_LOADS`` was not said.
     - low
     - Document fixed: a cancel takes at most four cycles and ``TABLE_LOADS``
       counts completed loads only.
     - ``top_wide_tables_converge_m6`` (the count, and quiet within 16
       cycles), and the bound checkers of the decoder control, the lane
       tables and the top level, which time the cancel from the cycle in
       which no job needs the set and check that the load is not counted, in
       ``iter_ctl_sequence``, ``lane_tbl_banks``,
       ``top_wide_tables_converge_m6`` and ``top_wide_tables_abort_m6``.
   * - X14
     - With CRC-24 and 1,536 GF(64) information symbols, the byte-serial CRC
       takes about 1,152 cycles, so the decision memory is released late and
       the next job's first variable-node pass waits in every job.
     - low
     - Fixed in ``kl_output``: the CRC takes a whole 128-bit beat a cycle, one
       cycle behind the packer, through a constant XOR matrix for each
       polynomial, and has no FIFO of its own. It runs over whole beats with
       the received field, which matches when the remainder is zero. A CRC
       job of 1,536 GF(64) symbols now completes 104 cycles after its first
       read in the output unit test, as without a CRC (1,161 before).
     - ``top_review_crc_rate`` (GF(16), default build) and
       ``top_review_crc_rate_m6`` (GF(64)) time back-to-back converging
       decodes of a 3 x 16, Z = 128 code with 1,664 information symbols with
       CRC-24 and without it, check every result against the model and
       allow the CRC 32 cycles a job (it now costs 0 cycles, against 523 and 939 before the fix). ``output_basic`` and its builds require
       the same cycles with CRC-16, CRC-24 and no CRC, and ``a_crc_steps``
       and ``a_crc_tail_zero`` check the steps.
   * - X15
     - A LOAD_PROFILE during a 288-word set broadcast fills the loader's FIFO
       and holds the shared read channel, stopping every reader for most of the
       broadcast.
     - low
     - Fixed in ``kl_profile_tbl``: the loader reads the header and then
       requests of at most 32 beats, each issued only when its 64-word load
       buffer has a place for every word of it, so it takes every image beat
       in the cycle it arrives. A broadcast now holds back only the loader's
       next request, never the shared read channel.
     - ``top_review_read_channel_m6`` posts a LOAD_PROFILE on another ring
       while a GF(64) decode loads 288-word sets and the next decode reads
       HARQ input and samples, checks the jobs against the model and allows
       no R beat to wait more than 16 cycles (the longest wait is now 0
       cycles, 1 before the read fetch units and 286 before the fix). ``profile_tbl_load`` at all four sizes
       checks that no image beat waits, also behind back-to-back set
       broadcasts, and ``c_load_waits_for_room`` marks a request held back.
   * - X16
     - The document claimed unchanged logic for the builds with ``GF_M_MAX`` =
       4 although the set split changes every build, and its budgets predate
       the change.
     - low
     - Document fixed: only the symbol and label logic is unchanged there, and
       the budgets are measured again on the changed RTL.
     - ``top_targets``.
   * - L1
     - A layered profile whose phase 2 starts at iteration 2 decodes the zero
       codeword after a job that left zero decisions. Every layer of
       iteration 1 is clean, so a trigger on the first unclean layer never
       fires, and layer 0 of iteration 2 waits for sets that nothing loads.
     - high
     - In iteration 1 the next phase's sets load from layer 0, because a job
       never ends in iteration 1. Every layer that waits for a set has that
       set's load started or queued.
     - ``top_layered_zero_decisions`` decodes exactly this case against the
       model under the cycle watchdog (no wait, 2 set loads). The checker of
       ``kl_iter_ctl`` asserts that a waiting layer gets its missing set's
       load, and ``iter_ctl_sequence`` runs the trigger in iteration 1.
   * - L2
     - A decode on slot 1 is accepted, then a LOAD_PROFILE of slot 1. A rule
       that stops loads from a slot with a load pending would stop the
       decode's next-phase loads while the load waits for the decode.
     - high
     - A pending LOAD_PROFILE never stops a set load. Loads stop only while
       the slot is invalid or being rewritten.
     - ``top_layered_reload``: a layered job switches phase after the reload
       of its slot is accepted, and every job matches the model with its own
       tables.
   * - L3
     - Under the plain rule each layer ends with its last row group leaving
       alone, so the check-node lanes of the layered default code run about
       20% over edges / lanes, and the plan had claimed the 5% limit for
       layered jobs.
     - medium
     - The activity target is checked at the default flooding profile, as for
       every other profile (R8). The layered figures are reported as
       measured, and an early layer start, which is allowed where it gives the
       plain rule's results, is not built.
     - ``top_targets`` reports the layered default code's iterations,
       throughput, latency, lane activity and loads per job beside the
       flooding figures (check-node lanes 1.200 x edges x layers / Mb). The
       README lists the figure as a known issue.
   * - L4
     - Phase 2 at iteration 4 and only the last layer of iteration 3 is not
       clean, so the load starts at the end of iteration 3 and layer 0 of
       iteration 4 waits for a whole load.
     - low
     - The budget gives up to one load time of wait per phase switch.
     - ``top_layered_last_layer_wait`` runs exactly this case against the
       model and bounds ``TABLE_WAIT`` by the budget (134 cycles measured,
       against 132 plus a margin of 8).
   * - L5
     - Decode A's decisions are being read out behind a stalled result write.
       Layered decode B waits for their release and is aborted, and layered
       decode C follows. If C waited only after a job that wrote decisions,
       its layer 0 would overwrite A's decisions, and if it waited for one
       release per job, it would wait forever.
     - high
     - One ownership flag on the decision memory, dropped when a job whose
       result ``kl_output`` reads is handed over and raised by
       ``dec_release``. Aborted and failed jobs never touch it. This is the
       rule the RTL already had, and the specification now states it.
     - ``top_layered_review_ownership_abort`` and
       ``top_layered_review_ownership_error`` (B fails on a read error)
       stall A's result write and check A, B and C against the model.
   * - L6
     - The check-node lanes of a layered job run about 1.20 x edges / lanes,
       against the requirement's 1.05.
     - medium
     - As L3: the requirement's activity target is checked at the
       throughput target's conditions, on the default flooding profile, and
       holds there. The layered figure is reported and listed in the README's
       known issues, and the early layer start that would bring it down is
       not built.
     - ``top_targets`` (layered figures).
   * - L7
     - Two budget figures did not follow from the stated pipeline: the GF(64)
       layer drains (4 x 19, not 4 x 21) and the wait when only the last
       layer starts the load (about 132 cycles, one set load after the other,
       not 125).
     - low
     - Document fixed, with the point at which a layer's clean flag is known.
     - ``top_layered_last_layer_wait`` measures the wait (134 cycles).
   * - L8
     - With phase starts 1, 3, 3, 4 the "next phase" could be read as phase
       1, which never runs. With a limit of 1 and phase 1 at iteration 2 one
       document loaded phase 1 and the other did not.
     - low
     - The next phase is p(k + 1), the phase that iteration k + 1 runs, and
       it is loaded only when k + 1 is within the job's limit.
     - ``top_layered_review_shared_starts`` counts the set loads of a job
       that runs into iteration 4, and
       ``top_layered_review_single_iteration`` checks that a one-iteration
       job loads no set of phase 1.
   * - L9
     - Byte 258 was reserved and ignored in version 2 images, so an older
       image with a 1 there would decode layered with flooding tables, and one
       with 2 or more would now be refused.
     - low
     - Images with the schedule byte are version 3. A version 2 image loads
       as flooding whatever its byte 258 holds. The project's writer keeps
       flooding images at version 2.
     - ``top_layered_review_header_versions`` and ``top_layered``
       (``version_2_flooding``, ``schedule_refused``) load both versions
       with each byte against the model, and ``profile_tbl_load`` refuses
       schedules 2 and 255 and version 4.
   * - L10
     - Whether ``TABLE_WAIT`` counts a cycle in which the decoder also waits
       for the decision release, and whether it wraps.
     - low
     - Specified as built: only cycles held by a table set alone count, one
       cycle late, and the counter wraps at 2^32.
     - ``regs_jobq_flow`` checks the counter, ``iter_ctl_sequence`` the
       registered wait, and ``top_layered_review_ownership_abort`` bounds the
       first decode's count.
   * - L11
     - "Layer r + 1" could be read as row r + 1 when rows are listed out of
       order.
     - low
     - Document fixed: the next layer is the next row in the row-order list.
     - ``top_layered_stop`` and ``iter_ctl_sequence`` use rows in other
       orders.
   * - L12
     - The specification did not say whether a job's first step waits for
       the previous job's steps to drain.
     - low
     - Every pass and layer ends on ``mm_idle``, so the next job's first step
       comes after the last write of the job before it.
     - ``top_layered_review_after_flooding_stop`` runs a layered decode right
       behind a flooding job that stops with its last writes in flight.
   * - L13
     - Reading the other edges "at the step's shift" is right only if the
       edge memory holds a circulant's messages in symbol order, which was not
       stated.
     - low
     - Document fixed: it does, as in flooding.
     - ``msgmem_perm_random`` and every layered top-level test.
   * - L14
     - "After the first layer that is not clean" could mean its first nonzero
       syndrome or its last write-back.
     - low
     - Document fixed: the request is made once the layer has drained.
     - ``top_layered_last_layer_wait`` and ``iter_ctl_sequence``.

Pairs of short codewords
------------------------

Pairs of short codewords were planned with a review of their own, whose rows
are P1 to P4. The specification of pairs then had one more reviewer with the
requirements and the changed architecture and interface only, whose faults
are P5 to P10. That reviewer also named five places where two readers could
build different things (rows P11 to P15), and each is now settled in the
specification. The feature is not built yet, so no row is covered by a run
yet, and the last column names the tests written for it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - At the default build an edge bank has 384 words and the short default
       code 160 a bank. Splitting the bank by its top address bit makes
       region 0 256 words, so the second decode placed at word 192 shares a
       port with the first, and placed at 256 it overflows the bank. The
       32-lane and 12,288-edge builds have the same depth.
     - high
     - Each bank is built as two arrays, the lower and upper half of its
       depth, each with its own ports. The array is chosen by comparing the
       full address with half the depth.
     - Not yet run. Written for it: ``top_pairs``, ``top_pairs_l8``, ``top_pairs_l32``, ``top_pairs_m4``
       and ``top_pairs_m6`` decode the largest short code of each build in
       both regions, and ``top_pairs_review_largest`` (default, 8 and 32
       lanes) also a code that fills every word of a region. The message
       memory's checker asserts that no array port takes two accesses in a
       cycle.
   * - P2
     - A pair's first decode fails its sample read and the second fills region
       1. If the survivor then addressed the half from symbol 0 as a decode
       alone, it would read the first decode's partial fill over an older
       complete codeword and could complete OK with another job's data.
     - medium
     - A surviving member keeps its region, offsets and region flag and only
       leaves the alternation.
     - Not yet run. Written for it: ``top_pairs_review_failed_first`` (a read error and an abort on the
       first fill, with an older codeword in region 0) and
       ``top_pairs_errors``.
   * - P3
     - The gain of a pair was first put at 1.6 to 1.8. Recomputed, it is
       (2X - 1) / X for X iterations each, and lower where the two counts
       differ, because a half is held until its slower decode ends.
     - medium
     - The budget gives the gain from 2 E[max(X_A, X_B)] passes a pair.
     - Not yet run. Written for it: ``top_targets_pairs`` reports the throughput with ``CTRL.PAIR`` clear
       and set, flooding and layered, beside the model's estimate.
   * - P4
     - A flooding pair of two rings loads the variable-node set of a new
       phase. The first decode's ring is aborted, the one-decode rule cancels
       the load, and the second decode waits for a second load of the same
       set.
     - low
     - A load is cancelled, when its decode ends or its ring is aborted, only
       if no decode left in the decoder, nor the half waiting next, needs it.
     - Not yet run. Written for it: ``top_pairs_abort_set_load`` and ``top_pairs_review_shared_set`` count
       the set loads and the wait cycles. The bank proof covers two contexts.
   * - P5
     - Two transmissions of one codeword pair. The second member's HARQ read
       used to wait until the first decode was handed to the decoder after
       its HARQ write, but a pair's half is handed over only after both fills,
       so the read would combine with the old buffer, or wait for ever.
     - high
     - The first member's HARQ write is issued as soon as its fill ends, and
       every HARQ read waits for the write responses of all earlier HARQ
       writes.
     - Not yet run. Written for it: ``top_pairs_review_harq`` (three transmissions, slow write responses)
       and ``top_pairs_harq``.
   * - P6
     - A pair's second decode converges first and is handed to the output
       only after the first one's result. With its region flag set at
       hand-over, the next half's region-1 decode could overwrite its
       decisions while HALT holds the first result back.
     - high
     - A region's flag is raised when a decode in it starts its first
       variable-node pass or first layer and drops only with the output
       stage's release of that region, which comes for every decode it takes.
     - Not yet run. Written for it: ``top_pairs_review_held_result`` sets HALT between the two result
       writes with the next pair behind them.
   * - P7
     - In a flooding pair the check-node stream needs a row-order entry and
       the variable-node stream a column-order entry in the same cycle, which
       one list index cannot give, so the streams would take turns.
     - medium
     - List port A takes a row index and a column index, and each stream has
       its own step generator.
     - Not yet run. Written for it: ``profile_tbl_load`` reads both entries at different indices, and
       ``top_targets_pairs`` measures the pair throughput.
   * - P8
     - An aborted context that stops at once leaves an open node in the
       variable-node lanes, so the partner's groups chain onto it or the
       region's write-backs never retire.
     - medium
     - An aborted context stops where a decode alone would (a flooding pass
       at its end, a layer at the next row-group boundary) and ends once its
       steps have drained.
     - Not yet run. Written for it: ``top_pairs_review_abort_sweep_flooding`` and
       ``top_pairs_review_abort_sweep_layered`` sweep the abort over many
       cycles of a pass and of a layer, and ``top_pairs_abort_decode``.
   * - P9
     - ``PAIRED`` was defined by decodes that run, while ``CTRL.PAIR`` may be
       cleared during a fill that still pairs, and a member may be aborted
       before the decoder takes the half.
     - low
     - ``PAIRED`` counts halves whose two fills ended without error or
       abort.
     - Not yet run. Written for it: ``top_pairs_review_paired_count`` and ``top_pairs_control``.
   * - P10
     - The budget gave a pair fill of 512 cycles and a layered drain of 17.
       Scaled from the fill of 2,048 symbols it is about 700 cycles, and the
       drain is d + 14.
     - low
     - Budgets corrected, with the gain as a function of the iteration
       count.
     - Not yet run. Written for it: ``top_targets_pairs``.
   * - P11
     - Whether two decodes pair depends on when the second is dispatched,
       which the ports do not show.
     - low
     - Specified: results and order never depend on it, and one named case
       always pairs.
     - Not yet run. Written for it: ``top_pairs_review_forced`` checks ``PAIRED`` in that case.
   * - P12
     - Whether ``TABLE_WAIT`` counts a cycle in which the stream also still
       issues the other decode's pass.
     - low
     - Specified: it does not.
     - Not yet run. Written for it: ``top_pairs_phase_loads`` bounds the count.
   * - P13
     - When the transfers of the next half complete, which changes what
       ``dec_waiting`` and the table rules see.
     - low
     - Specified: only when both contexts are free, and the waiting half is
       the decode waiting next.
     - Not yet run. Written for it: ``iter_ctl_sequence`` and ``frontend_fill``.
   * - P14
     - Whether a decode's first pass waits for steps of an aborted decode of
       the half before still in flight in its regions.
     - low
     - Specified: it does, and a context ends only once its steps have
       drained.
     - Not yet run. Written for it: ``top_pairs_review_abort_sweep_flooding`` runs the next pair behind
       each abort.
   * - P15
     - Whether "the decode waiting next" is only the first transfer of a half,
       which may carry an error.
     - low
     - Specified: it is the whole half, whose members share slot and
       generation.
     - Not yet run. Written for it: ``top_pairs_review_failed_first``.
