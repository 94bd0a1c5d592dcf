=============
Design review
=============

1 Method
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, recomputed its
budgets and reported faults that they could show with a failing case. A second
reading of the plan and the requirements added the cases of section 3. Each
entry below gives the case, its severity, the fix taken into the specification,
and the test or run that covers it.

2 Findings of the first review
==============================

The following table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A host miss waits for the nominal code after a program leaves the
       program-verify code applied, and no client moves the code again.
     - high
     - The code returns to nominal at the end of every operation that changed
       it and at once for a pending host read.
     - pe_program (host read in the cycle after the command ends), host_suspend, settle_dr8, scan_cases (host reads during a scan), host_settle_error (a nominal code that never settles ends the read with ERROR), bank unit bench, bank proof (held host read ends within SETTLE_TIMEOUT + RD_WAIT cycles)
   * - DR-2
     - An erased line of 137 ones is not a codeword, so erased reads are
       flagged and count as fails.
     - high
     - Affine code: a fixed mask is XORed into the check bits.
     - SECDED unit bench (every single error, 20,000 double errors, all-ones data), host_erased, scan_exact
   * - DR-3
     - A fill written in the next address phase lets a read hit a half-replaced
       entry.
     - high
     - The fill lands one cycle before the next address phase can be sampled,
       and no compare hits an entry being filled or invalidated.
     - host_burst, host_lru, host_invalidate, host unit bench (fill kill, no hit in a fill or invalidate cycle)
   * - DR-4
     - A scan spans the record commit of a relocation and mixes two physical
       sectors.
     - medium
     - The scan latches the physical sector and any swap of its bank aborts
       it. The patrol skips repair candidates and sectors under relocation.
     - scan_cases (abort by a CAM swap), patrol_smoke (relocation of the
       sector during its patrol scan: one counted retry that scans the spare,
       one spare used; the candidate skipped in the next round),
       patrol_relocate (a relocation committed under a patrol scan ends it,
       the retry reads the spare and one spare is used; a sector under
       relocation is passed over)
   * - DR-5
     - A torn record copy decides the vote differently on later boots.
     - high
     - The boot rewrites the chosen snapshot into a blank slot before ready.
     - rec_power_loss (a cut in each of the 15 pulses, four noisy boots each), record-store unit bench
   * - DR-6
     - A torn slot reads blank on a later boot and hides the records above it.
     - high
     - Every boot reads all 64 slots, a slot is blank only when every cell
       reads 1 at the erase-verify code, and records go only above the highest
       slot that is not blank.
     - rec_torn, rec_boot, record-store unit bench
   * - DR-7
     - The bridge handshake replays or invents a request after a reset of one
       domain.
     - high
     - The system side follows the request toggle with SYS_RESET while it is
       in reset, for five cycles after, and while it sees the TCK domain in
       reset. A TCK reset clears the request toggle at once, and the toggle
       crosses with one synchronizer stage more than the TCK reset, so the
       system side holds before the toggle moves.
     - jtag unit bench (system reset swept over the first 24 cycles after an
       update, a reset ending at the update, TCK reset swept over 30 cycles
       with tck running or stopped, overlapping resets), formal proof
       cbr_jtag_bridge (bounded), jtag_dr7 (command starts, W1C clears and
       program starts, each cut by trst_n alone or by a system reset alone at
       swept offsets, side effects counted), jtag_reset_tck, jtag_reset_sys
       (no take on the register bus after a system reset)
   * - DR-8
     - A settle-done still high from the old code lets a strobe sense under a
       moving reference.
     - high
     - The sequencer keeps its own settled flag, set only after settle-done is
       seen low and then high.
     - settle_case5, settle_dr8, bank_strobe_nominal (a lone settle-done high in cycle 4 or 5 of the code), bank unit bench, sense-reference checker in every test
   * - DR-9
     - A reset synchronizer on the bus front end drops the transfer in the
       first cycle after reset.
     - high
     - rst_n is used directly in the system domain.
     - host_first_cycle, regs_first_cycle, reset_ahb_miss, reset_apb,
       jtag_reset_sys (APB read in the first cycle after a system reset that
       cut a bridge request), reset_jtag (the same with the TAP busy)
   * - DR-10
     - An uncorrectable miss needs one more cycle and HRDATA passes through the
       corrector.
     - medium
     - The strobe is loaded at the end of the address phase and every AHB
       output comes from a flop.
     - host_remap and host_rd_wait (latency of good and uncorrectable misses, remapped and plain), synthesis timing (make synth)
   * - DR-11
     - Target 2 at the top level takes too long to simulate.
     - medium
     - Target 2 is measured in the BIST bench with one top-level scan.
     - scan noise bench (200 sectors, one bank) and scan_noise_top

3 Cases of the second review
============================

The following table lists the cases of the second review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A read held through the boot load strobes the physical sector it looked
       up before the CAM was loaded.
     - high
     - A held read is looked up again in every cycle and accepted only in the
       cycle of its strobe.
     - host_remap_first, host unit bench (held read redirected by a CAM change)
   * - R2-2
     - A torn record makes every boot rewrite a slot until the log is full.
     - high
     - The rewrite happens only when the chosen slot is unclean or a slot that
       is not blank lies above it, so a torn record costs one slot. A failed
       rewrite raises the record error and the bank still becomes ready.
     - rec_boot (no rewrite on the next boot), rec_power_loss, rec_full
   * - R2-3
     - The boot rewrite reuses the sequence number of a torn record that a
       later boot may accept.
     - high
     - The accepted record in the highest slot wins, whatever its sequence
       number.
     - rec_boot (the highest slot wins over a higher sequence number)
   * - R2-4
     - Host misses every few cycles preempt the verify settle of a program
       for ever.
     - high
     - After PREEMPT_LIMIT preemptions in a row the client completes one read
       first, and a resumed erase pulse runs at least RESUME_MIN cycles.
     - pe_starve, bank unit bench (preemption bound)
   * - R2-5
     - Settle-done from an aborted code change marks the nominal code settled.
     - high
     - Settle-done is ignored for four cycles after every change and must be
       high when the flag is set.
     - settle_case5, bank unit bench (aborted change)
   * - R2-6
     - A sector that exhausts its erase pulses cannot be relocated because its
       copy hits a double error.
     - medium
     - To be settled with the repair engine: after an exhausted erase the copy
       is skipped and an erased spare is mapped, and after an exhausted program
       the failing line is written from the command data.
     - not built yet (repair engine is a later unit)

4 Findings of the protocol models and the tests
===============================================

The Murphi models of the repair protocol and of the record log and the
top-level and unit tests found the following cases after the plan was fixed.
The repair model's counterexamples M1 to M5 confirmed rules that were already
in the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M6
     - A record write or boot rewrite fails after a copy was pulsed, and user
       programs go on under a mapping that a later boot may change.
     - high
     - After a record error the bank refuses user program and erase until
       reset, and a command not yet taken ends ABORTED.
     - rec_lock, Murphi model (run.sh shows the rule is needed)
   * - T-1
     - With read noise of half a step, erased cells just under the
       erase-verify code made blank log slots read as written on some boots,
       and each such boot rewrote the record above them until the log was
       full.
     - high
     - The blank check reads halfway between the erase-verify code and
       nominal.
     - rec_power_loss
   * - T-2
     - A user program started between two copies of a record write ran in
       the gap and ran to the end when the write then failed.
     - medium
     - A user command waits while the record store is busy.
     - rec_lock
   * - T-3
     - A write of NOMINAL_REF in the address phase of a host miss let the fast
       path strobe at the old code.
     - high
     - The fast path compares the applied code with NOMINAL_REF from flops.
     - bank unit bench (nominal change case)
   * - T-4
     - With read noise of half a step, the program blank check at the
       erase-verify code refused programs of freshly erased spares at random,
       and relocations retired good spares.
     - high
     - The program blank check reads halfway between erase verify and
       nominal, at the blank-check code of the record log.
     - repair_reset (seed 31), pe_program
   * - T-5
     - The relocation copy stage kept reading after the erase of a spare ran
       out of pulses, read on through the record write and could carry lines
       of the old source into the next relocation.
     - high
     - The copy stage stops whenever a spare is retired.
     - repair_no_spare, repair checker (no source read after the record
       write)
   * - T-6
     - A lower read ending by settle time-out in the cycle a host read arrived
       was armed as preempted, so the client's next request could go ahead of
       a pending host read.
     - medium
     - A request that ends by settle time-out is not armed.
     - formal proof of the bank (preempt task)
   * - T-7
     - A TCK reset cleared the request toggle while the system side ran the
       last request (first seen with overlapping resets). A new update set
       the toggle back, and the end of the old request acknowledged the new
       one, which was never carried out.
     - high
     - A request whose toggle moves while it runs completes without an
       acknowledge, so the next toggle is taken as a new request.
     - found by an earlier run of the formal proof cbr_jtag_bridge at step
       53; covered by the jtag unit bench (tck_reset_stalled: the register
       side stalls a request across a TCK reset and the next update), which
       fails with the fix taken out; the proof at depth 56 does not reach the
       case
   * - T-8
     - A compaction cut by a reset after its first record reached slot 0 of
       the new sector left a torn record there, which one boot accepted and
       a later boot rejected (record log model).
     - high
     - At boot the inactive sector is erased when its slot 0 is written and
       none of its slots holds an accepted record.
     - record log model (its variant without the clear fails), record store
       unit bench, rec_compact
   * - T-9
     - A compaction erased the other sector while the newest record of the
       active sector was unclean, so a reset in the compaction could leave no
       whole copy of the latest mapping (record log model).
     - high
     - A compaction erases only while the active sector is blank or holds a
       clean record of the current table; otherwise the write ends with the
       record error. Entry D-2 replaces this condition.
     - record log model, checker a_compaction_erase_allowed, rec_compact,
       trim_blank_part
   * - T-10
     - A compaction after a write that gave up a slot of the old sector used
       the next sequence number, which the given-up slot could also hold
       readably (record log model).
     - medium
     - Such a compaction and a compacting boot rewrite take the current
       number plus two.
     - record log model, rec_compact
   * - T-11
     - The program and erase engine took the live codes at every command of
       a relocation or a compaction, so a band change in the middle of one
       split its verify loops across two trims.
     - high
     - The bank holds the codes taken after the start of a record write or
       relocation for every command of it.
     - trim_during_ops
   * - T-12
     - The sum of NOMINAL_REF, PV_OFFSET and a trim above 511 wrapped in its
       10-bit adder, so the program-verify code saturated to 0 and set a
       false clamp.
     - medium
     - The sum saturates at 255.
     - trim unit bench

5 Findings of the review of the trim table and the log compaction
=================================================================

The sections of the plan on the two-sector record log and the temperature
trim table were reviewed in the same way before their design work. The
following table lists the findings and the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LT-1
     - A hot power-on with a stored table of TRIM_READ +5 and TRIM_EV +9
       reads the records before any sample at untrimmed codes. Erased cells
       read 0 at the blank-check code, slot 63 reads not blank, the rewrite
       finds no slot and the record error blocks every program, erase and
       repair at every hot boot.
     - serious
     - The boot reads both trim areas first, waits for the first sample (at
       most TRIM_STALE cycles), sets the band without hysteresis and loads
       the log at the effective codes.
     - trim_boot_extreme (each extreme, full and near-full log)
   * - LT-2
     - The band resets to 0 and a cold start samples inside band 0. The band
       never changes, so the effective codes are never recomputed and the
       cold phase reads untrimmed. Enabling the trims or loading a table at
       a steady temperature does the same.
     - serious
     - The effective codes follow the applied trims in every cycle, and the
       first sample after the trims become active sets the band directly.
     - trim_first_sample, trim unit bench
   * - LT-3
     - TRIM_READ +15 with TRIM_PV -2 gives nominal 143 and program verify
       142, so a program ends OK with cells that read 1. Other tables put
       erase verify above nominal.
     - moderate
     - Clamps keep program verify above nominal and erase verify two below,
       with a sticky flag. Tables that break the order are refused at a
       store and rejected at boot.
     - trim_clamp, trim unit bench, register unit bench
   * - LT-4
     - Effective codes registered a cycle after the register write let a
       miss in the write cycle strobe at the old code.
     - moderate
     - A change-pending flag, set on the edge of the register write or band
       change, blocks every host strobe until the sequencer has settled at
       the new code, which loads one edge later (section 7, R-1).
     - trim_nominal_write, host_code_change, trim unit bench, bank proof
       with free codes
   * - LT-5
     - Samples alternating across a bound every 40 cycles keep the nominal
       code moving, and every host miss waits without the settle time-out.
     - moderate
     - TRIM_DWELL allows one band change per 256 cycles or more, and the
       host wait bound is stated with one band change.
     - trim_toggle, trim unit bench
   * - LT-6
     - Trims forced to zero while no table is loaded make a tester's table
       do nothing on a blank part.
     - moderate
     - A test-mode table write makes the registers the table in use until
       reset.
     - trim_blank_part
   * - LR-1 (log)
     - Refresh and repair records fill the 64 slots of a log that is never
       erased, and every later record write is refused for good.
     - serious
     - Two log sectors compacted in turn. The other sector is erased, its
       trim area written and the new snapshot written into its first slot,
       which makes it active on commit.
     - rec_compact, record store unit bench, record protocol model,
       compaction proof

6 Findings of the review of the read-disturb refresh
====================================================

The section of the plan on the read-disturb counters and refresh was reviewed
in the same way before its design work. The following table lists its
findings and the tests that cover them. LR-1 appears above for its log part,
and here for the refresh part.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A host loop that misses the line buffers on one sector crosses a
       24-bit threshold within a second. Each main-sector refresh writes two
       records, so a 64-slot log that is never erased is full within seconds.
     - serious
     - Two log sectors compacted in turn, 31-bit counters, refresh spares
       taken in turn, and the wear per refresh given in the specification.
     - refresh_compact (several compactions, resets during two of them),
       refresh_main (spares in turn)
   * - LR-2
     - A user program of line n ends EXHAUSTED and leaves a PATCH candidate.
       A refresh of the sector then reads line n as a double error and makes
       a new candidate that replaces the PATCH and loses its data.
     - serious
     - A refresh of a sector with a candidate is dropped, and a refresh never
       replaces a valid candidate.
     - refresh_double, refresh_meets, repair unit bench
   * - LR-3
     - A spare loses two cells of a line after its program verify. The
       refresh records the sector on it, erases the main sector, and the only
       good copy is gone.
     - serious
     - Every copy is read back at nominal through ECC and compared with the
       source read again before a record names the destination.
     - refresh_weak_spare, repair unit bench, refresh protocol model
   * - LR-4
     - A reset between the two records of a main-sector refresh leaves the
       sector on the spare for good, because no record can say that the main
       sector is good again.
     - moderate
     - Spare state 3, mapped with the home sector good. The next refresh of
       such a sector goes home without a free spare.
     - refresh_reset (a reset at every phase), refresh_home, record store
       unit bench, refresh protocol model
   * - LR-5
     - An erase clears a queued sector's counter but the entry stays, so a
       second crossing queues it twice. A queued spare is freed and given to
       another sector, whose fresh data is then refreshed.
     - moderate
     - Entries leave the queue on erase, relocation, refresh, retirement and
       release of their sector, found by comparing the four entries, and a
       head below the threshold is dropped.
     - disturb_queue, disturb_threshold, disturb unit bench, disturb proof
   * - LR-6
     - Bank 0 has its record error and a candidate that can never issue, and
       the rule that candidates go first stops every refresh of bank 1.
     - moderate
     - A candidate goes first only while it can be issued, and a bank with
       its record error starts no refresh.
     - refresh_rec_error, register unit bench
   * - LR-7
     - A sector read half the threshold in every drive cycle is never
       refreshed, and the patrol then finds it weak and spends a spare on it.
     - moderate, not fixed
     - Keeping 264 counters per bank in the information block would wear it
       far more than it saves. The specification states that counts restart
       at reset and that the patrol's margin scans guard across resets.
     - disturb_reset (a counter read after a reset returns 0)

7 Findings of the code review of the trim, log and read-disturb release
=======================================================================

A reading of the landed RTL, tests and documents, and a run of the
continuous-integration target from a fresh clone, found the following cases.
R-1 also carries finding LB-4 of the review of the BCH plan, whose code-load
rule it adopts.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - Synthesis missed the clock by 38.6 ps from penable through the shared
       address multiplexer into the register read multiplexers, and in the
       trim code adders fed by the write data. Loading the codes one edge
       later instead would let a miss whose address phase ends on that edge
       strobe at the old code (LB-4).
     - high
     - Each transfer is registered before any decode and APB takes one wait
       state. The effective codes load one edge after the write or band
       change, and a change-pending flag set on the edge itself masks the
       host fast path until the sequencer settles at the new code.
     - make synth, host_code_change, trim_nominal_write, register and trim
       unit benches, bank proof with free codes
   * - R-2
     - A patrol scan aborted by a refresh swap was a counted retry in one
       section and a skip of a held sector in another, depending on how long
       the hold outlasted the swap.
     - medium
     - A held sector is skipped only until its first scan request. A scan
       aborted by a relocation or refresh swap waits for the release and is
       retried as a counted retry. A candidate is skipped. The patrol sees a
       hold one cycle past the release, so the candidate that a refresh
       ending UNCORRECTABLE makes is skipped rather than scanned on its
       spare, and the aborted scan is counted within a bound of the release.
     - refresh_meets, patrol_relocate, register unit bench, patrol checker
   * - R-3
     - Reads of five or more main sectors of a bank in turn at the shortest
       spacing used every cycle of the one-port counter RAM, so counter
       reads and head checks waited past their 16-cycle bound.
     - medium
     - The main-sector counters sit in a one-read one-write register file,
       two a row, with a masked registered write and a bypass of the two
       latest writes. A probe waits at most one cycle.
     - disturb unit bench (thrash mode, no waiver), disturb_thrash, disturb
       proof
   * - R-4
     - The repair engine ended a command a fixed four cycles after its last
       counter event, a constant matched to the event path of the disturb
       unit.
     - low
     - The disturb unit raises events_settled when no event is left in its
       pipeline, and the engine ends on it.
     - repair unit bench, repair checker, disturb checker
   * - R-5
     - A full active log sector whose newest record read with one corrected
       bit could never compact, so every later record write of the bank
       failed.
     - high
     - A compaction needs a whole newest record (three copies that decode
       and agree after correction) instead of a clean one.
     - rec_full_newest, rec_compact, record store unit bench, record log
       model (drift runs)
   * - R-6
     - A trim store cut by reset in copy 2 of its trim area voted a
       complete, a torn and a blank copy, and the table changed from boot
       to boot.
     - medium
     - A trim word is taken only when its third copy is not blank at the
       blank-check code. A faint tear of the third copy can still read
       either way, so the boot settles its choice: it finishes the
       compaction whose trim word it took, or erases an untaken trim area of
       a sector without an accepted record.
     - rec_trim_cut, rec_compact, record store unit bench, record log model
       (trim tear run, trim_no_settle)
   * - R-7
     - The compaction's first record and the refresh records were cut by
       reset in one copy only, and the reference model had no HV time-out.
     - low
     - Tests cut each of the three copies, and the reference model predicts
       the time-out of a spare or main-sector erase.
     - rec_compact, refresh_reset, refresh_hv_timeout
   * - R-8
     - The host timing checker took RD_WAIT 0 literally, although the
       sequencer captures at RD_WAIT 0 as at 1.
     - low
     - The specification states that RD_WAIT 0 acts as 1, and the checker
       and the reference model follow it.
     - host_rd_wait (RD_WAIT 0 added)

8 Findings of the review of the BCH mode
========================================

The section of the plan on the BCH read code and the one-edge code-load rule
was reviewed in the same way before the design of the bank mode. The following
table lists the findings, the fixes with the sections of the interface
specification that carry them, and the tests that cover them. A test marked
planned does not exist yet. The trim-area tear that
this review noted beside LB-1 is entry R-6.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LB-1
     - A store to BCH mode is cut by reset in copy 2 of its trim area with
       copy 3 blank. The vote passes its CRC on one boot and fails on the
       next, so one boot runs BCH and another SECDED, and BCH data is
       decoded with the wrong code and partly "corrected" with OKAY.
     - serious
     - The mode is the type of every record (0xA SECDED, 0xB BCH), taken
       from the record chosen at boot after any rewrite. The trim word
       carries no mode, and a new mode takes effect only at the next boot
       (sections 10.1 and 17.3 of the interface specification).
     - bch_mode_store (a mode change of each bank by REC_MODE.STORE, a
       record write and a reset, not cut), and bch_mode_cut (a record write
       and a store that change the mode in either direction, cut by reset
       in each copy of the record, in copy 1 of a record in the last slot
       and in each copy of the trim area of the store, each cut followed by
       boots with read noise. Every boot must show a mode that the table of
       section 17.3 of the interface specification allows and the mode of
       the boot before unless that boot became ready with the record error,
       and every boot after the first the mode of the record that the
       reference model chooses.)
   * - LB-2
     - One cell of line 2k never verifies, the pair program ends EXHAUSTED
       and line 2k + 1 stays erased. Both lines then read ERROR or wrong data
       with OKAY, and the relocation copy of the candidate meets an
       uncorrectable source.
     - serious
     - Line 2k + 1 runs its own program loop whatever the outcome of line
       2k, and the command ends EXHAUSTED afterwards with the unverified
       cells of each line in PE_RESULT (sections 17.5 and 17.7 of the
       interface specification).
     - bch_pe_stuck (a stuck cell in line 2k: EXHAUSTED, PE_STATUS and
       PE_RESULT against the model, the pulses of each line counted at the
       macro pins, both lines read through the decoder with one corrected
       bit, and a COPY relocation of the candidate's sector read again
       before and after a reboot, then a stuck cell in line 2k + 1 of
       another pair). The PATCH of a pair is checked by
       bch_relocate on an uncorrectable pair, not on this candidate.
   * - LB-3
     - A host miss preempts a golden pass between the two lines of a pair,
       and the decoder pairs the BIST line 2k with the host line 2m. The
       host gets ERROR or wrong data and the golden RAM wrong values.
     - serious
     - A pair is one arbitration unit, and no other read is strobed between
       its first strobe and the capture of its last read. The host wait
       bounds behind another client's pair are restated (section 17.4 of
       the interface specification).
     - bch_host_other_pair (a host miss in every cycle of a golden pass
       pair with 1 and 3 votes, with the pairs checked unbroken at the
       pins, the data compared with the model and the wait bound checked),
       and bch_host_copy_pair (the same for a source pair of a COPY
       relocation and a read-back pair of a refresh, with the wait bound
       taken from the bank state of each address phase and of the cycle
       after it, since a client request pending in the address phase can
       issue in it, section 4.2 of the interface specification).
       bch_random runs relocations and refreshes of BCH sectors among
       random host reads.
   * - LB-4
     - NOMINAL_REF moves on edge E0 and the effective code loads on E1. A
       miss whose address phase ends on E1 sees the bank idle and settled
       and strobes at the old code.
     - serious
     - A change-pending flag set on E0 takes the fast path away until the
       sequencer settles at the new code (entry R-1, section 15.4 of the
       interface specification). The second read of a host pair waits for
       the new code in the same way (section 17.4 of the interface
       specification).
     - host_code_change, bch_code_change
   * - LB-5
     - The plan gave the BCH miss as at most 2 x RD_WAIT + 8 cycles and
       measured only targets 1 to 3 in BCH mode, a figure of its own beside
       target 4.
     - serious
     - Target 4 is measured in both modes. The macro access of a pair is two
       accesses run back to back, so every BCH miss takes 2 x RD_WAIT + 4
       cycles (7 with RD_WAIT of 0 or 1), remapped or not, for every decode
       outcome (section 17.4 of the interface specification).
     - bch_latency (hit and miss latency, remapped and not, for 0, 1 and 2
       corrected bits and an uncorrectable pair, at RD_WAIT 11 and 3, with a
       SECDED bank beside the BCH bank), bch_latency_low (the same at RD_WAIT
       0 and 1)

9 Findings on the laid-out BCH design
=====================================

Cases worked through the laid-out design and its checkers found the
following faults. Each is mended in the RTL or the checker, with a test that
failed before the mend, except D-5, a case worked through the bank rules of
the specification, which corrects a bound of the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - With PREEMPT_LIMIT 0, RD_WAIT 3 and a settle of 12 cycles, a host
       miss during the golden pass of a margin scan is strobed only after
       the last line of the pass, about 1,800 cycles later, against the 40
       cycles of the preempted-client row of section 4.2. The limit
       protected every lower read, and the count returned to 0 after each.
     - serious
     - A lower read or group that ends while a host read waits hands the
       bank to that host read when the limit is 0, so the limit means that
       no code change is preempted and the host waits for at most one read,
       vote group or pair group (sections 6.2, 4.2 and 17.4 of the interface
       specification). Limits 1 to 15 are unchanged.
     - host_preempt_zero, the bank unit bench at limit 0, the preempt task
       of the bank proof
   * - D-2
     - A reset in copy 2 of a record appended into slot 63 of the active
       sector leaves a record that is accepted but not whole. Every boot
       refused the compaction, so the bank kept the record error and took no
       program, erase, relocation or refresh again.
     - serious
     - The erase of a compaction is allowed while the active sector holds a
       whole record in any slot or the chosen record is stable (copies 0
       and 1 whole, copy 2 not blank), so the boot compacts the new mapping
       (sections 10.4 to 10.7 and 17.3 of the interface specification).
       Entry D-4 replaces this definition of a stable record and widens the
       condition.
     - rec_full_newest, rec_compact, the record store unit bench, the
       record-log model
   * - D-3
     - An untrimmed bank strobes a host miss whose address phase ends on
       the write edge of NOMINAL_REF at the old code, as section 15.4 of the
       interface specification gives, and a checker assertion that compared
       it with the nominal code of the next cycle stopped the simulation.
     - moderate
     - The checker compares each host read, the second of a pair included,
       with the nominal code of its issue cycle, and asserts that no host
       read issues while the change-pending flag is high.
     - host_nominal_edge, the bank unit bench case of the write edge, the
       safety tasks of the bank proof
   * - D-4
     - Sector 264 is full of whole records. A record write compacts into
       265 and is cut by reset before copy 2 of its record, and each later
       boot rewrites that record into the next slot of 265 and is cut in
       copy 1, until 265 is full. No slot of 265 is then whole and its
       chosen record is not stable, so every boot refused the compaction and
       became ready with the record error, and the bank never took a program
       or erase again.
     - serious
     - A slot is stable when its copies 0 and 1 read right at the
       program-verify code, a measurement of their margin, so the
       compaction record of the case, whose copies 0 and 1 completed, is
       stable and the boot compacts its mapping into 264. A stable record in
       any slot of the active sector allows the erase of a compaction, and
       so does an other sector that held no accepted record at boot or was
       erased by the boot. A full newer sector with no whole or stable slot
       and no copy 2 written, as left when the compaction record is cut in
       copy 1, is passed over at boot when the other sector holds an
       accepted record, and the boot erases it (sections 10.4, 10.5 and 10.7
       of the interface specification). A full sector with no whole or
       stable slot in which some copy 2 is written still keeps the record
       error while the other sector holds an accepted record. It needs a
       copy 0 or 1 that lost its program-verify margin in two or more
       cells, or a read error, in every slot whose copy 2 is written.
     - rec_full_unstable (the case above, and the same with copy 1 of slot 0
       torn, in each bank and both), rec_pass_over (the pass-over finished
       by a compaction, the pass-over followed by condition 4, a stable
       slot below an unstable chosen record, a drifted cell in a blank copy
       2, and the cases that keep the record error), rec_cut_random, the
       record store unit bench cases of the pass-over and of conditions 2
       and 4, the record-log model with variants that each leave out one
       part of the mend
   * - D-5
     - With RD_WAIT 2, E 26 and PREEMPT_LIMIT 0, the program pass of a
       register margin scan with one vote ends at code 192, and the code
       returns to 128 in cycle t, the address phase of a host miss. The
       scan's next pass moves the code to 160 in cycle t + 13 and strobes in
       cycle t + 38, the code is back at 128 in cycle t + 41, and the host
       read is strobed in cycle t + 66. W is 65, against the 60 of the
       preempted-client row, which section 4.2 of the interface
       specification gave as the bound at this limit.
     - moderate
     - The design is unchanged. At limit 0 a lower read can also take the
       bank while the code settles back to nominal for the host read, so the
       wait is bounded by one settle span more than the row, 3E + V(R + 1) +
       R + 3, and 3E + 2VS + R + 4 behind a pair (sections 4.2 and 17.4 of
       the interface specification).
     - No test builds the case. host_preempt_zero and the bank unit bench
       hold every host read at limit 0 to the row of a preempted client, one
       settle span below the bound, and pass.
