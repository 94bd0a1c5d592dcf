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
     - TBD
   * - DR-2
     - An erased line of 137 ones is not a codeword, so erased reads are
       flagged and count as fails.
     - high
     - Affine code: a fixed mask is XORed into the check bits.
     - TBD
   * - DR-3
     - A fill written in the next address phase lets a read hit a half-replaced
       entry.
     - high
     - The fill lands one cycle before the next address phase can be sampled,
       and no compare hits an entry being filled or invalidated.
     - TBD
   * - DR-4
     - A scan spans the record commit of a relocation and mixes two physical
       sectors.
     - medium
     - The scan latches the physical sector and a swap of that sector aborts
       it.
     - not built yet (margin BIST and repair are later units)
   * - DR-5
     - A torn record copy decides the vote differently on later boots.
     - high
     - The boot rewrites the chosen snapshot into a blank slot before ready.
     - TBD
   * - DR-6
     - A torn slot reads blank on a later boot and hides the records above it.
     - high
     - Every boot reads all 64 slots, a slot is blank only when every cell
       reads 1 at the erase-verify code, and records go only above the highest
       slot that is not blank.
     - TBD
   * - DR-7
     - The bridge handshake replays or invents a request after a reset of one
       domain.
     - high
     - Each side loads its toggle from the other side when it leaves reset.
     - not built yet (test access port is a later unit)
   * - DR-8
     - A settle-done still high from the old code lets a strobe sense under a
       moving reference.
     - high
     - The sequencer keeps its own settled flag, set only after settle-done is
       seen low and then high.
     - TBD
   * - DR-9
     - A reset synchronizer on the bus front end drops the transfer in the
       first cycle after reset.
     - high
     - rst_n is used directly in the system domain.
     - TBD
   * - DR-10
     - An uncorrectable miss needs one more cycle and HRDATA passes through the
       corrector.
     - medium
     - The strobe is loaded at the end of the address phase and every AHB
       output comes from a flop.
     - TBD
   * - DR-11
     - Target 2 at the top level takes too long to simulate.
     - medium
     - Target 2 is measured in the BIST bench with one top-level scan.
     - not built yet (margin BIST is a later unit)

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
     - TBD
   * - R2-2
     - A torn record makes every boot rewrite a slot until the log is full.
     - high
     - The rewrite happens only when the chosen slot is unclean or a slot that
       is not blank lies above it, so a torn record costs one slot. A failed
       rewrite raises the record error and the bank still becomes ready.
     - TBD
   * - R2-3
     - The boot rewrite reuses the sequence number of a torn record that a
       later boot may accept.
     - high
     - The accepted record in the highest slot wins, whatever its sequence
       number.
     - TBD
   * - R2-4
     - Host misses every few cycles preempt the verify settle of a program
       for ever.
     - high
     - After PREEMPT_LIMIT preemptions in a row the client completes one read
       first, and a resumed erase pulse runs at least RESUME_MIN cycles.
     - TBD
   * - R2-5
     - Settle-done from an aborted code change marks the nominal code settled.
     - high
     - Settle-done is ignored for four cycles after every change and must be
       high when the flag is set.
     - TBD
   * - R2-6
     - A sector that exhausts its erase pulses cannot be relocated because its
       copy hits a double error.
     - medium
     - To be settled with the repair engine: after an exhausted erase the copy
       is skipped and an erased spare is mapped, and after an exhausted program
       the failing line is written from the command data.
     - not built yet (repair engine is a later unit)
