======================================
Cobaltite-BISR interface specification
======================================

1 Design
========

The subsystem sits between an MCU bus fabric and a dual-bank NOR flash macro.
Host reads arrive over AHB5 and are served from a two-entry line buffer per bank
or from the macro, through a 16-entry sector remap CAM and a (137,128) SECDED
decoder. Each bank has a datapath of its own with an arbiter, a sense-reference
sequencer, a macro sequencer and a program and erase engine. A record store per
bank keeps the spare table as triple-redundant records in the information block
and loads it at power-on. An APB4 register block configures the timing, issues
program, erase and test commands and collects errors and interrupts.

The design has one build. Its sizes are constants of ``cbr_pkg`` and follow
from the array, as the following table gives.

=============================  ==============================================
Item                           Value
=============================  ==============================================
Banks                          2
Main sectors per bank          256 of 8 KB (logical sectors 0 to 255)
Spare sectors per bank         8 (physical sectors 256 to 263)
Information block per bank     16 KB (physical sectors 264 and 265)
Line                           128 data bits and 9 check bits (137 cells)
Lines per sector               512
Host byte address              22 bits: bank [21], sector [20:13], line [12:4]
Macro line address             18 bits: physical sector [17:9], line [8:0]
System clock                   425 MHz (2.353 ns)
TCK                            up to 50 MHz and at most half the system clock,
                               asynchronous to the system clock
Macro access time              25 ns (RD_WAIT reset value 11)
=============================  ==============================================

A cell reads 1 when its threshold lies below the applied reference code. Erased
cells read 1 and programmed cells read 0 at the nominal code.

2 Ports
=======

All ports are flat. Every output except ``tdo``, ``tdo_en``, ``fm_prog_en``
and ``fm_erase_en`` is driven from a flop of the system clock domain. ``tdo``
and ``tdo_en`` are driven from flops on the falling edge of ``tck``.
``fm_prog_en`` and ``fm_erase_en`` are a flop of the system clock domain
gated by ``fm_hv_ready`` (section 6.3). Port names are lower case.

2.1 Clock and reset
-------------------

The following table lists the clock and reset ports.

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
clk         in     1      system clock, 425 MHz
rst_n       in     1      system reset, active low, synchronous to clk
tck         in     1      JTAG test clock
trst_n      in     1      JTAG reset, active low, asynchronous
==========  =====  =====  ======================================================

2.2 AHB5 read port
------------------

The AHB5 port is a read-only slave with a 32-bit data bus. The following table
lists its ports.

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
hsel        in     1      slave select
haddr       in     32     byte address, bits [31:22] are ignored
htrans      in     2      IDLE, BUSY, NONSEQ, SEQ
hsize       in     3      transfer size, every size returns the whole word
hburst      in     3      accepted, each beat is a single transfer
hprot       in     7      ignored
hwrite      in     1      a write gets the ERROR response
hwdata      in     32     ignored
hmastlock   in     1      ignored
hnonsec     in     1      ignored
hexcl       in     1      ignored, exclusive transfers are not supported
hmaster     in     4      ignored
hready      in     1      transfer done on the bus
hreadyout   out    1      slave ready
hresp       out    1      0 OKAY, 1 ERROR
hrdata      out    32     read data
hexokay     out    1      always low
==========  =====  =====  ======================================================

2.3 APB4 register port
----------------------

The following table lists the APB4 ports. The register map is given in
section 11.

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
psel        in     1      select
penable     in     1      access phase
paddr       in     12     byte address
pwrite      in     1      write
pwdata      in     32     write data
pstrb       in     4      byte strobes
pprot       in     3      ignored
pready      out    1      transfer done, low in the first access cycle
prdata      out    32     read data
pslverr     out    1      error response
==========  =====  =====  ======================================================

Every transfer has exactly one wait state. The request is registered at the
end of the setup phase, PREADY is low in the first access cycle and high in the
second, and PRDATA and PSLVERR are valid only while PREADY is high. A transfer
therefore takes three cycles, and the next setup phase can follow in the cycle
after PREADY is high.

2.4 JTAG
--------

The JTAG port follows IEEE 1149.1. Section 13 describes the test access port
and its register bridge.

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
tms         in     1      test mode select
tdi         in     1      test data in
tdo         out    1      test data out, changes on the falling edge of tck
tdo_en      out    1      output enable of tdo, high in Shift-IR and Shift-DR
==========  =====  =====  ======================================================

2.5 Flash macro
---------------

Each bank has one slice of the macro ports, indexed by bank. The following
table lists them.

===============  =====  ===========  ================================================
Port             Dir    Width        Description
===============  =====  ===========  ================================================
fm_rd_strobe     out    [2]          one-cycle read strobe
fm_addr          out    [2][18]      line address, physical sector [17:9], line [8:0]
fm_rdata         in     [2][137]     read data, data [127:0], check [136:128]
fm_ref_code      out    [2][8]       sense reference code
fm_settle_done   in     [2]          reference settled
fm_hv_req        out    [2]          high-voltage request
fm_hv_mode       out    [2]          0 program, 1 erase
fm_hv_ready      in     [2]          high voltage ready
fm_prog_en       out    [2]          program pulse enable
fm_prog_mask     out    [2][137]     cells to program, 1 applies the pulse
fm_erase_en      out    [2]          erase pulse enable for the sector in fm_addr
===============  =====  ===========  ================================================

2.6 Status
----------

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
irq         out    1      OR of the enabled interrupt status bits
bank_ready  out    2      bank has loaded its records and serves host reads
==========  =====  =====  ======================================================

2.7 Temperature sensor
----------------------

The temperature sensor delivers its samples synchronous to ``clk``. Section 15
describes how they trim the reference codes. The following table lists the
sensor ports.

==========  =====  =====  ======================================================
Port        Dir    Width  Description
==========  =====  =====  ======================================================
temp_code   in     8      sensor code, rises with temperature
temp_valid  in     1      one-cycle strobe of a new sample in temp_code
==========  =====  =====  ======================================================

3 Clocks and resets
===================

``rst_n`` is asserted at any time and released synchronously to ``clk``, as
HRESETn is. It is used directly by every flop of the system domain, so every
unit leaves reset on the same edge. An AHB address phase or an APB setup phase
in the first cycle after ``rst_n`` rises is accepted.

A system reset drops every pulse enable and the HV request on the next edge,
aborts every operation, clears the line buffers and both copies of the CAM,
and starts the record load of both banks again. While a bank loads its records,
``bank_ready`` of that bank is low. AHB reads to it are held with wait states
until it is ready. Program, erase, raw-read and record commands to it are
refused with PSLVERR.

The TCK domain holds the test access port and the TCK half of the register
bridge. The system clock must run at least twice as fast as TCK. ``trst_n`` is
asserted asynchronously and released through a reset synchronizer, so the TAP
leaves Test-Logic-Reset no earlier than the second rising edge of ``tck`` after
``trst_n`` rises. TMS held high on those edges, as a conforming sequence has
it, loses nothing. Five rising edges of ``tck`` with ``tms`` high also put the
TAP in Test-Logic-Reset. At power-up both resets must be asserted together, and
``rst_n`` must be held for at least four rising edges of ``clk``.

A reset of one domain alone leaves the other domain running, and the bridge
neither creates nor repeats a register access because of it. Section 13.4
gives the rules.

4 Host read port
================

4.1 Transfers
-------------

A transfer is taken when ``hsel``, ``hready`` and ``htrans[1]`` are high at a
rising edge of ``clk``. IDLE and BUSY transfers, and cycles with ``hsel`` low,
get a zero-wait OKAY. A write gets a two-cycle ERROR response: ``hreadyout``
low with ``hresp`` high, then both high. Byte and halfword reads return the
whole aligned word. Each beat of a burst is handled as a single transfer. The
read data of an ERROR response is not defined.

The block decodes ``haddr[21:0]``. Bit 21 selects the bank, bits [20:13] the
logical sector and bits [12:4] the line. ``hrdata`` returns bits
``[32*w+31:32*w]`` of the corrected line, where ``w`` is ``haddr[3:2]``.

4.2 Latency
-----------

Cycle 0 is the address phase and cycle k is the k-th cycle of the data phase.
The data phase ends in the cycle in which ``hreadyout`` is high. The following
table gives the data-phase length with the bank idle at the nominal code.

====================================================  ============
Case                                                  Cycles
====================================================  ============
Line-buffer hit, remapped or not                      1
Miss, remapped or not, correctable or uncorrectable   RD_WAIT + 3
====================================================  ============

A miss follows this schedule. The read strobe is high in cycle 1 and
``fm_addr`` holds the physical line from cycle 1. The macro data is captured
at the end of cycle RD_WAIT. The syndrome and error flags are formed in
cycle RD_WAIT + 1. The corrected line is ready in cycle RD_WAIT + 2, when it
is written into the return register and the line buffer. An uncorrectable
line makes cycle RD_WAIT + 2 the first ERROR cycle and cycle RD_WAIT + 3 the
second. Otherwise ``hreadyout`` rises in cycle RD_WAIT + 3 with OKAY.
An RD_WAIT of 0 acts as 1 here and in every other timing of this
specification, so a miss then takes 4 cycles.
A bank in BCH mode reads a pair for every miss and follows the schedule and
bounds of section 17.4.

The CAM lookup is made from ``haddr`` in the address phase and its result is
always used, so remapped and unremapped reads take exactly the same number of
cycles.

When the bank is busy, a missing read is held with wait states. The following
table gives the extra wait W before its strobe, so the strobe comes in cycle
W + 1. R stands for RD_WAIT, S for SUSPEND_CYCLES, M for RESUME_MIN, P for
PROG_PULSE and V for the vote count of the client. E is the settle span, the
cycles from the first cycle of a new code on ``fm_ref_code`` to the first cycle
in which a read may be strobed. E is k + 3, with k the cycle of section 6.2, so
it is at least SETTLE_MIN + 3 and at least 9 (88 with the macro's 200 ns
settle). A code change is pending in the cycle after a clock edge that can
move the nominal code of the bank (section 15.4).

The fast path is off while a lower client has a request pending (section 6.1),
so such a request can issue in the address phase of a miss at an idle bank.
The bank state of the following table then counts that request as started in
the address phase. A read issued in the address phase is a read in flight, a
code change for it makes the reference not nominal, and a pulse started then
is a program or erase pulse, so the rows below bound the wait.

=========================================  ==================================================
Bank state at the address phase            Extra wait W, at most
=========================================  ==================================================
another read in flight                     R + 1
reference not nominal, read in flight      R + 2 + E
reference not nominal, no read             E + 2
code change pending, read in flight        R + 3 + E
code change pending, no read               E + 3
program pulse                              the larger of the rest of P and E, plus 1
first suspend of an erase pulse            S + 3
erase pulse after an erase-verify read     the larger of S + 3 and E + 1
resumed erase pulse                        M + S + 2, or the rest of the pulse plus 1
records loading after reset                0 after ``bank_ready`` rises
client preempted PREEMPT_LIMIT times       2E + V(R + 1) + R + 3
=========================================  ==================================================

A program pulse starts right after its program-verify read, and the code
returns to nominal while the pulse runs, so a short pulse can leave the host
waiting for the settle at nominal. With a PREEMPT_LIMIT of 0 every lower
client that reads counts as preempted in the table above, and the wait behind
any lower read is at most 3E + V(R + 1) + R + 3, one settle span more than
that row, because a lower read can also take the bank while the code settles
back to nominal for the host read. A preempted client whose own code never
settles keeps the bank for up to SETTLE_TIMEOUT cycles before its request ends
with the settle time-out, and the host read waits for that.

No host read is ever strobed while the nominal code is not settled. When the
nominal code does not settle within SETTLE_TIMEOUT cycles of its change, the
host read that waits for it in that cycle ends with the two-cycle ERROR
response. The first ERROR cycle is the cycle after the time-out. On a bank with
no other client active, the data phase of such a read lasts at most
SETTLE_TIMEOUT + RD_WAIT + 3 cycles. SETTLE_ERR_COUNT counts the read,
SETTLE_ERR_ADDR keeps the host byte address of the word read (bit 21 the bank)
and the HOST_SETTLE interrupt status bit is set. The sequencer then drives the
nominal code again (section 6.2) and the next host read waits for that settle,
so every later read tries again and is served once the macro settles.

4.3 Line buffers
----------------

Each bank has two 128-bit line buffers tagged with the logical line (bank,
sector, line). A hit makes its entry the most recent. A miss fills the least
recent entry, or an invalid one first, with the corrected line. An
uncorrectable line is not filled.

A program or erase pulse start in a bank and a CAM swap of that bank invalidate
both entries of that bank in the same cycle. A tag compare never hits an entry
that is invalidated or filled in that cycle. When an invalidation of the bank
falls between the strobe of a read and its fill, the data is still returned to
the host but the line is not filled.

4.4 Held reads and remapping
----------------------------

A missing read that cannot strobe in cycle 1 keeps its logical line. Its
physical sector is looked up in the CAM again in every cycle until the bank
accepts it, and the bank accepts it only in the cycle in which it issues its
strobe. A read held through the record load after reset, or through a CAM
swap, therefore goes to the physical sector that is mapped when it is
strobed.

4.5 ECC events
--------------

A corrected single error returns the corrected word with OKAY. The register
block counts it and keeps the host address of the word. An uncorrectable line
returns ERROR. The register block keeps the host address and the syndrome. Both
events raise their interrupt status bits.

5 SECDED code
=============

The read code is a (137,128) extended Hamming code made affine. Codeword bits
[127:0] hold the data and bits [136:128] the check bits.

Each of codeword bits 0 to 135 has a Hamming position from 1 to 136. Check bit
j (j from 0 to 7, codeword bit 128 + j) sits at position 2^j. Data bit i sits
at the (i + 1)-th integer from 3 upward that is not a power of two, so data
bit 0 is at position 3, data bit 4 at 9 and data bit 127 at 136. Linear check
bit j is the XOR of the data bits whose position has bit j set. Check bit 8
(codeword bit 136) is the parity of the 128 data bits and check bits 7:0.

The encoder XORs the mask 0x188 into the nine check bits. The mask is the
linear check bits of all-ones data, inverted, so an erased line of 137 ones is
the codeword of all-ones data. The decoder removes the mask before it forms the
syndrome. Syndrome bits 7:0 are the XOR of the positions of all set bits among
codeword bits 0 to 135, and syndrome bit 8 is the parity of all 137 bits.

The following table gives how the decoder classifies a syndrome s.

=================================================  ==========================================
Syndrome                                           Outcome
=================================================  ==========================================
s = 0                                              no error
s[8] = 1 and s[7:0] <= 136                         single error, corrected (check bit 8 when
                                                   s[7:0] = 0, else the bit at position s[7:0])
any other nonzero s                                uncorrectable, data returned uncorrected
=================================================  ==========================================

An odd number of three or more errors can look like a single error and be
miscorrected.

6 Bank operation
================

6.1 Arbitration
---------------

Each bank serves its clients in this fixed priority: host reads, the program
and erase engine, the record store, the repair engine, the margin BIST and test
raw reads. A request carries the operation, the physical line, the reference
code and the vote count (1, 3 or 5). Each client gets its responses in request
order. Reads are spaced RD_WAIT + 1 cycles apart, and later reads are issued
while earlier data is still in the vote and decode stages.

A lower client never acts in a cycle in which the host fast path may strobe.
A request that arrives at an idle bank therefore waits one cycle, so the fast
path needs no arbitration.

Every response carries the last raw read, the voted codeword, the corrected
data and the single and double flags with the syndrome. A vote of 3 or 5 makes
that many back-to-back reads at one code and takes the per-bit majority.

6.2 Sense reference
-------------------

The reference code changes only when no read is between its strobe and its
capture. The sequencer keeps a settled flag of its own. The flag is cleared in
the cycle a new code is driven. Cycles of a code are counted from 1, its first
cycle on ``fm_ref_code``. ``fm_settle_done`` is ignored in cycles 1 to 4,
because the macro may take up to three cycles to drop it. After that it must
be seen low in one cycle and high in a later cycle k, with k at least
SETTLE_MIN. The bank registers the pin, so the flag is set at the end of cycle
k + 1 and is high from cycle k + 2. A read issues only while the flag is set,
and its strobe comes in the next cycle, so the first strobe at a code comes in
cycle k + 3 at the earliest. A code that does not settle within SETTLE_TIMEOUT
cycles ends the waiting request with a settle time-out status and the code
returns to nominal. A write of SETTLE_MIN or SETTLE_TIMEOUT reaches a settle in
progress one cycle later than a new one, because the bank compares the cycle
count a cycle ahead.

A code that times out while a request still waits for it, such as the nominal
code for a host read, is driven again unchanged and settles by the same rule.
The pins show no change then, so the macro does not drop ``fm_settle_done``
for it, and a low already seen for that code counts for the new attempt.

The code returns to NOMINAL_REF at the end of every operation that changed it,
and at once when a host read is pending, whatever code is applied. While it
returns to nominal for a host read, every lower client is held off. A lower
client whose code change has been preempted by host reads PREEMPT_LIMIT times
in a row completes its next read (or vote group, or pair group in BCH mode)
before a waiting host read is served. Once a client has completed such a read
while a host read waits, that host read is served before the same client's
next read. A preemption counts when the preempting host read issues, so at
most PREEMPT_LIMIT + 1 host reads are served between two reads of a preempted
client. With a PREEMPT_LIMIT of 0 no code change is preempted, and every lower
read goes ahead of a waiting host read at any code, the nominal one included.
At most one read, vote group or pair group of a lower client is then
completed while a host read waits, and the host read is served next. Host
reads always use the nominal code and one vote.

A write of NOMINAL_REF takes the fast path away from the cycle after its write
edge, by the change-pending flag of section 15.4, so no host read whose address
phase follows the write edge is strobed at the old code. A read whose address
phase ends on the write edge is strobed at the old code (section 15.4). The
code then moves to the new nominal value and settles before the next host read.

6.3 Macro sequencing
--------------------

The following table gives the rules of the macro pins of one bank.

=======================  =================================================================
Pin                      Rule
=======================  =================================================================
fm_rd_strobe             one cycle high, never during a pulse, never while not settled
fm_addr                  stable from the strobe until the data is captured, and during pulses
fm_ref_code              stable from every strobe until its data is captured
fm_hv_req, fm_hv_mode    raised before the first pulse of a command, dropped at its end
fm_prog_en               PROG_PULSE cycles, only with fm_hv_ready high in this cycle and the last
fm_erase_en              ERASE_PULSE cycles in all, with fm_hv_ready as for fm_prog_en
fm_prog_mask             stable while fm_prog_en is high
=======================  =================================================================

The HV request waits HV_TIMEOUT cycles for ``fm_hv_ready``, after which the
command ends with an HV time-out and the request is dropped. Reads are allowed
while HV is up and no pulse is active. Program and erase enables are never high
together.

An erase pulse is suspended for a pending host read. The enable drops, the
sequencer waits SUSPEND_CYCLES, serves the host reads that are pending and then
resumes the pulse for its remaining time. A resumed pulse runs for at least
RESUME_MIN cycles, or its whole remainder if that is shorter, before it can be
suspended again. Program pulses are never suspended. The line buffers of the
bank are invalidated in the first cycle of every pulse, including each resume
of a suspended erase pulse.

The bank registers ``fm_hv_ready``. The HV time-out, the pulse state and the
resume of a suspended erase act on the registered copy, one cycle after the
pin. The pulse enables are gated by the pin and by its registered copy, so an
enable is high only in a cycle in which ``fm_hv_ready`` is high and was high in
the cycle before. A drop of ``fm_hv_ready`` in cycle t of a pulse takes the
enable low in cycle t. The sequencer sees the drop in cycle t + 1 and ends the
pulse there with an HV time-out, so the enable stays low from cycle t on even
when ``fm_hv_ready`` rises again in cycle t + 1.

7 Program and erase
===================

7.1 Program
-----------

A program command writes one 128-bit line, encoded to 137 cells. The engine
first reads the line at the blank-check code, halfway between the erase-verify
code and nominal (NOMINAL_REF minus EV_OFFSET / 2, rounded down). A cell that
must stay 1 and reads 0 makes the line not blank, and the command ends with
NOT_BLANK and no pulse. The blank check does not read at the erase-verify code
itself, because read noise on a cell that only just passed erase verify would
then refuse programs at random. A read at the program-verify code (NOMINAL_REF plus
PV_OFFSET) then finds the cells that must become 0 and still read 1. Each pulse
applies to those cells only and is followed by a verify read at the
program-verify code. A line with no cell to program ends OK with no pulse.
When cells still fail after PROG_MAX_PULSES pulses, the command ends EXHAUSTED.

7.2 Erase
---------

An erase command pulses the whole sector and then reads every line at the
erase-verify code, where every cell must read 1. At the first failing line the
engine pulses again and resumes the verify at that line. When a line still fails
after ERASE_MAX_PULSES pulses, the command ends EXHAUSTED.

7.3 Status
----------

The following table lists the command status codes.

=====  ===============  ===================================================
Code   Name             Meaning
=====  ===============  ===================================================
0      OK               done, every cell verified
1      NOT_BLANK        program refused, no pulse
2      EXHAUSTED        pulse limit reached, sector is a repair candidate
3      HV_TIMEOUT       high voltage not ready in time
4      SETTLE_TIMEOUT   a verify code did not settle in time
5      ABORTED          ended by a reset or a higher-priority abort
6      ODD_LINE         program of an odd line in BCH mode, no pulse (section 17.5)
=====  ===============  ===================================================

A command is taken only while the engine is idle. Busy is high until the
command ends, done is a one-cycle pulse, and the status and pulse count hold
until the next command is taken. The pulse count counts the pulses that ended
normally. The reference codes and pulse limits are taken from the
configuration when the command is taken. An erase with ERASE_MAX_PULSES of 0
ends EXHAUSTED with no pulse. Erase verify keeps up to four reads in flight and
drops the answers of reads issued past a failing line.

A logical command is looked up in the CAM again in every cycle until the
engine takes it, so it runs on the mapping in force at that cycle.

An EXHAUSTED command on a logical sector makes that sector a repair candidate,
which the register block shows.

8 Margin scan
=============

8.1 Scan sequence
-----------------

The margin BIST measures where the cells of one sector change state as the
reference code moves. One engine serves both banks. A scan is started through
the registers with a bank, a sector (logical, looked up in the CAM at the
start, or physical in test mode) and a vote count of 1, 3 or 5. The physical
sector is latched when the scan starts, and NOMINAL_REF and the margin limits
are sampled then too.

The golden pass reads all 512 lines at NOMINAL_REF and keeps the corrected data
of each in a 512 x 128 RAM. The expected value of every cell is the encode of
its golden line. For a reference code r, the program-state count F_P(r) is the
number of cells expected 0 that read 1, and the erase-state count F_E(r) the
number of cells expected 1 that read 0, over the 70,144 cells of the sector and
on the voted reads. The golden pass gives both counts at nominal. Every later
pass reads all 512 lines at one code and counts both. Each pass, the golden
pass included, appends its code and counts to a step log of 64 entries.

A double error in the golden pass ends the scan as UNCORRECTABLE, and a logical
sector then becomes a repair candidate. Reads are issued back to back with up
to four in flight, so a pass with single reads on an idle bank takes about
512 x (RD_WAIT + 1) cycles.

8.2 Edge search
---------------

Each state is searched for two criteria, K = 1 and K = 16 fail bits. The
program side searches codes above nominal, where F_P rises, and the erase side
codes below nominal, where F_E falls. Each criterion keeps a bracket of two
codes. The end where the count is below K starts at nominal. The other end
starts at the virtual code 256 on the program side and -1 on the erase side.
When the count at nominal already reaches K, that edge is at nominal and its
bracket is closed.

The next code of a side is the midpoint, (lo + hi) >> 1, of its widest open
bracket, with K = 1 first on a tie, so the first program pass at a nominal of
128 is code 192 and the first erase pass code 63. After a pass at code c, each
bracket of the side moves its end on the side where the count at c falls to c,
but only toward its other end. Under read noise an end can so pass the other
end. A bracket is closed when its ends are adjacent codes. The program side
runs first and a side ends when both brackets are closed or after 16 passes. An
edge whose count never reached K (its end is still the virtual code) is not
found.

8.3 Interpolation and results
-----------------------------

For a found edge, a is the end of the bracket with F < K and b the adjacent
code, and d is +1 on the program side and -1 on the erase side. The edge
position, in sixteenths of a step, is 16a + d q with

    q = floor(16 (K - F(a)) / (F(b) - F(a)))

which lies between 0 and 16. q comes from a sequential restoring divider. The
truncation puts the position within (-1/16, 0] of the exact value on the
program side and within [0, +1/16) on the erase side. The margin, signed in
sixteenths, is the position minus 16 x NOMINAL_REF on the program side and
16 x NOMINAL_REF minus the position on the erase side. An edge at nominal has
margin 0. A not-found edge reports position 0 and margin 0.

A sector is weak when a found edge has a margin below its limit, the program
limit for the program side and the erase limit for the erase side. Edges that
are not found do not make a sector weak.

8.4 End of a scan
-----------------

The following table gives how a scan ends.

=================================================  ======================
Event                                              Status
=================================================  ======================
both sides searched                                OK
double error in the golden pass                    UNCORRECTABLE
read response with a settle time-out               SETTLE_TIMEOUT
pulse on the scanned sector (program or erase)     ABORTED
CAM swap of the scanned bank                       ABORTED
abort written to the registers                     ABORTED
bank not ready                                     ABORTED
=================================================  ======================

When two causes meet in one cycle, the first in the order of the table from
the second row down wins. Requests already presented to the bank are taken and
their answers drained before done. Results and the weak flag are cleared when a
scan starts. A scan that ends early reports no edges and keeps the log entries
it made. Host reads to the scanned bank are served between scan reads and the
golden RAM stays valid.

9 Relocation
============

9.1 Command
-----------

One repair engine serves both banks and relocates one logical sector at a
time. A command names the bank, the logical sector and one of three modes.
The fourth mode, REFRESH, is described in section 16.

==========  ==================================================================
Mode        Use
==========  ==================================================================
COPY        copy all 512 lines of the sector to a spare
NO_COPY     map an erased spare without a copy, after an erase of the sector
            ended EXHAUSTED, whose lines would decode as double errors
PATCH       copy all lines, but take one line from the command data, after a
            program of that line ended EXHAUSTED
==========  ==================================================================

A command is refused, and ends at once with REFUSED, when the bank is not
ready, the record store is busy or has its record error set. A refused
command raises neither busy nor the hold.

9.2 Sequence
------------

The engine takes the spare table of the bank from its record store. The source
is spare j when spare j is mapped to the sector, and otherwise the main sector.
The lowest free spare is erased. A spare whose erase ends EXHAUSTED is retired
and the next free spare is tried. The lines are then read from the source at
the nominal code through ECC, with reads kept ahead of the programs, and
programmed into the spare. A line of all ones needs no program, because the
erase verify of the spare has proved it blank. A spare whose program ends
EXHAUSTED is retired and the copy starts again on the next free spare.

After the copy, the new table maps the spare to the sector and retires a
spare that the sector used before. It goes to the record store as a record
write. The record store commits the three copies, writes the CAM shadow and
swaps, and only then does the engine end.

9.3 Results
-----------

The following table gives how a relocation ends.

====================  ==================================================================
Status                Outcome
====================  ==================================================================
OK                    record committed, CAM swapped, sector on the new spare
NO_SPARE              no free spare left; a record is still written when spares were
                      retired on the way, and the repair-failed interrupt is raised
UNCORRECTABLE         a source line held a double error; the line is reported, no
                      record is written and the mapping is unchanged
RECORD_ERROR          the record write failed; the bank then holds its record error
REFUSED               the command was not taken (section 9.1)
FAILED_READ           a read or a program or erase of the spare ended with a time-out
====================  ==================================================================

A spare left free by an ending without a record is erased again before its
next use. Spares retired before an UNCORRECTABLE or FAILED_READ ending are
not recorded, and a later relocation finds them again.

9.4 Coherence
-------------

Host reads of the sector go to its current physical sector until the CAM swap
and to the spare after it, so they always return the latest programmed data.
From the moment the command is loaded until the engine ends, the register block
does not hand a user program or erase of the sector to the program engine (a
command that already waits waits on), refuses a margin scan start of the
sector and refuses a test-mode record write to the bank. Commands to other
sectors proceed. A reset during the copy leaves no record, so the old mapping
stands. A reset during the record write follows the outcomes of section 10.7.

9.5 Automatic repair
--------------------

With AUTO_REPAIR set, the register block hands the repair candidate of a bank
to the engine when the engine is idle and the bank can take it. The candidate's
kind chooses the mode. An erase that ended EXHAUSTED gives NO_COPY, a program
that ended EXHAUSTED gives PATCH with the line and data of that program, and a
scan that ended UNCORRECTABLE or found the sector weak gives COPY. A weak scan
result becomes a candidate only while AUTO_REPAIR is set.

10 Repair records
=================

10.1 Record format
------------------

A record is a snapshot of the spare table of one bank. The following table gives
its 128 bits, which are stored as the data of one line.

===========  ==========================================================
Bits         Field
===========  ==========================================================
127:124      record type, 0xA for SECDED or 0xB for BCH (section 17.3)
123:112      sequence number
111:32       spare i at bits [32+10*i+9 : 32+10*i], i = 0 to 7
31:0         CRC-32 of bits 127:32
===========  ==========================================================

Each spare field holds the state in its upper two bits (0 free, 1 mapped,
2 retired, 3 home, section 16.3) and the logical sector in its lower eight. The CRC is the CRC-32 of
zlib (reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF)
over twelve bytes, sent most significant first, so the first byte is bits
127:120. A record is accepted when its type is 0xA or 0xB, its CRC matches and
no two spares in state 1 or 3 name the same logical sector.

10.2 Information block
----------------------

Physical sectors 264 and 265 of each bank each hold a record log and a trim
area, and exactly one of them is the active sector. The log of a sector has
64 slots, and copy c (0, 1 or 2) of slot k is line 64c + k. The trim area
holds three copies of a trim word in lines 192 to 197. Copy c is lines
192 + 2c (first line) and 193 + 2c (second line). Every line is stored as the
data of one codeword. Records are appended to the active sector, and its
slots are never erased while it is active. The record interface publishes
the active sector (``active`` 0 for sector 264, 1 for 265), and
REC_STATE.NEXT_SLOT gives the next blank slot of the active sector. Records go
only above the highest slot that is not blank, so a sector is full when its
slot 63 is not blank at the blank-check code of section 10.4.

Sequence numbers are compared modulo 4096. A number is newer than another
when it is ahead of it by 1 to 2047. The trim table held in the trim areas is
described in section 15.

10.3 Trim area
--------------

The trim word W[255:0] is the first line in bits 255:128 and the second line in
bits 127:0. The following table gives its fields.

===========  ==========================================================
Bits         Field
===========  ==========================================================
255:252      type, 0x5
251:240      sequence number
239:48       band b at bits [48+24*b+23 : 48+24*b], b = 0 to 7
47:32        zero
31:0         CRC-32 of bits 255:32
===========  ==========================================================

A band field holds BOUND[7:0], TRIM_READ[4:0], TRIM_PV[4:0] and TRIM_EV[4:0]
from its top down, with a zero in bit 0. The CRC is the zlib CRC-32 of
section 10.1 over 28 bytes, sent most significant first. A trim word is
accepted when its type and CRC match, its table passes the table rules of the
trim unit, and its third copy (lines 196 and 197) is not blank at the
blank-check code of section 10.4. A trim area is blank when all six of its
lines are blank at that code.

The copies are written in order, each with verify, so a third copy that is
not blank means that the first two are complete and decide the vote. A reset
in the first or second copy therefore leaves a word that is never accepted,
while a vote of a complete, a torn and a blank copy could pass its CRC on one
boot and fail on the next. A reset in the third copy leaves a word that is
accepted on every boot once a cell of that copy has passed the blank-check
code. The erase-verify code is not used for this check because erased cells
lie just below it and read noise could make a blank copy look written.

A fainter tear of the third copy can still read blank on one boot and not on
the next, and so can a trim area left by an erase that was cut in its pulse.
The boot therefore settles its choice with a write (section 10.4): it
finishes the compaction whose trim word it took, or erases a trim area whose
word it did not take. The table loaded by a boot that ends without a reset
and without the record error is then loaded by every later boot, until a
store or compaction writes another table in use into a trim area. An erase
cut in its pulse can also leave the records of its sector readable, so that
the sector becomes active with a trim area that reads either way, and the
table can then still differ between boots.

10.4 Boot load
--------------

After reset each bank loads its trim table and its records in the following
order. The bank becomes ready at the end.

1. Both trim areas are read at the nominal code without trims, sampled when
   the reads start, and the third copy of each area is read again at the
   blank-check code taken from the same codes. The three copies of each area
   are corrected, voted bit by bit and tested for acceptance (section 10.3),
   so a blank area is never accepted. The
   accepted word with the newer sequence number gives the table, which is
   reported to the trim unit in one cycle (``load_valid``, with
   ``load_found`` and ``load_table``).
2. The store waits for ``boot_go`` from the trim unit.
3. The logs of both sectors are read at the codes sampled when ``boot_go`` is
   seen, which are the bank's effective codes. Each log is read by the rules
   below. The newer sector is the one whose chosen record is newer. A sector
   without an accepted record is never the newer one while the other holds
   one, and with no record in either sector, sector 264 is the newer one.
   When both chosen records have the same sequence number, the newer sector
   is the one whose lowest accepted record is newer, and with equal numbers
   there too, sector 264. The newer sector becomes active unless it is
   passed over (below), and the other sector then becomes active. Both trim
   areas are then read again at the same codes, only to find whether each is
   blank, because the untrimmed codes of step 1 can make an erased area look
   written at extreme temperatures.
4. The other sector is erased when it was passed over in step 3, or when
   none of its slots holds an accepted record and either its slot 0 is not
   blank or its trim area is not blank and did not give the table.
5. The chosen record is written again when the log of the active sector needs
   it (below). When the table came from the trim area of the other sector,
   steps 4 and 5 are replaced by a compaction into that sector (below).
6. The table is written into the CAM shadow and swapped once the read-disturb
   counters of the bank are cleared (section 16.1), and only then does
   ``bank_ready`` rise.

A slot is blank when every cell of its three copies reads 1 at the
blank-check code, which lies halfway between the erase-verify code and
nominal (NOMINAL_REF minus EV_OFFSET / 2, rounded down). Erased cells sit
below the erase-verify code, so read noise cannot make a blank slot look
written. A torn pulse that moved cells past the blank-check code makes the
slot not blank on every boot. A fainter tear can read blank, which is
harmless. Its cells stay below the blank-check code and so read 1 at nominal,
and a record written over it must first pass the program blank check at the
same code, or the record moves to the next slot.

Each log is read in two passes. The first reads all 192 copies at the
blank-check code. The second reads the copies of the slots that are not blank
at the nominal code, and copies 0 and 1 of those slots again at the
program-verify code, NOMINAL_REF plus PV_OFFSET taken from the same codes as
the program engine forms it. The three copies of a slot are corrected, voted bit
by bit (an uncorrectable copy votes with its data bits as read) and tested for
acceptance. A read that ends with an error status counts as not blank in the
first pass and as unclean in the second. The accepted record in the highest
slot of a sector is that sector's chosen record, whatever its sequence number.
A slot is clean when its three copies decode without error and equal the voted
record. A slot is whole when its three copies decode without an uncorrectable
error and each equals the voted record after correction, so a copy with a
corrected bit error is whole but not clean. Each copy of a whole slot then
passes the CRC on its own. A slot is stable when its copies 0 and 1, read at
the program-verify code, decode without an uncorrectable error and each equals
the voted record after correction. A read at that code that ends with an error
status does not make the slot stable. A copy that reads right at the
program-verify code has every programmed cell but at most one at or above that
code, and the code corrects the one, so the copy reads the same at nominal on
every later boot, whatever happened to it before. A stable slot is therefore
accepted on every boot. Copies written with verify read right there, so a
reset in copy 2 of a record leaves a stable slot.

Copy 2 of a sector is written when copy 2 of any of its slots reads two or
more programmed cells at the blank-check code in the first pass, or its read
there ends with an error status. A single programmed cell, such as an erased
cell disturbed past that code, does not count. A record commits only when its
copy 2 ends OK, and a complete copy 2 holds dozens of programmed cells, so a
sector in which no copy 2 is written holds no committed record.

The newer sector is passed over when it is full, none of its slots is whole or
stable, no copy 2 of it is written, and the other sector holds an accepted
record. The other sector then becomes active, and its own chosen record gives
the table, the sequence number and the log end. A compaction cut in copy 1 of
its record, followed by boot rewrites that are each cut in turn until the
sector fills, leaves such a sector. It holds no committed record, so no user program,
erase or committed record write has run under its mapping, and the mapping of
the other sector is an outcome that section 10.7 allows for the writes that
were cut. The passed-over sector is erased before ``bank_ready`` rises, by
step 4 or, when the table came from its trim area, by the compaction of step
5. An erase of it that is cut leaves a sector that a later boot clears, passes
over again, or takes as the newer sector without a whole or stable slot,
because its copies 2 stay blank and its copies 0 and 1 only lose margin. Its
slots therefore never allow a compaction to erase the other sector.

The chosen record of the active sector is written again when it is not clean,
when a slot that is not blank lies above it, or when no record was accepted
while some slot of the active sector is not blank. It is written with the
chosen sequence number plus one (1 when none was chosen, with an empty table)
into the lowest blank slot above the highest slot that is not blank. When the
active sector has no such slot, the rewrite is a compaction (section 10.5) and
takes the chosen number plus two, because the record that was cut may keep the
number plus one in the old sector. A rewrite or erase that fails raises the
record error, and the bank still becomes ready with the chosen table.

A store or compaction writes the trim area of the other sector before its
record, so a trim area outside the active sector belongs to a compaction that
was cut before it committed. When the boot takes its word, it finishes that
compaction as a boot rewrite that compacts: the other sector is erased, its
trim area receives the table in use, and slot 0 receives the chosen record
with the chosen sequence number plus two. Its erase needs one of the
conditions of section 10.5, as every compaction does, and condition 4 holds
whenever the other sector holds no accepted record or was passed over. When
none holds, the boot first makes the rewrite of step 5, whose commit leaves a
whole record, and then finishes the compaction with the number after the
rewrite's. A rewrite that is itself a compaction is then refused with the
record error (section 10.5). When the boot does not take the word of such an
area, step 4 erases it. Either way no later boot can find a different trim
word, and a reset during these writes leaves the choice to the next boot, as
for the rewrite of a torn record. A failed erase or trim line ends the boot
with the record error and can leave the choice open.

The erase of step 4 removes a compaction that was cut before its record
committed. Its record can be torn in a way that the vote accepts on one boot
and rejects on another, so it would otherwise take over the bank at some later
boot after newer records were written to the active sector. A passed-over
sector is erased for the same reason. Any other sector that holds an accepted
record is kept, because all of its records are older than those of the active
sector.

A torn record costs at most one extra slot, because the rewrite makes a clean
slot that is the highest one, and later boots choose it without a rewrite. A
torn third copy can read clean on one boot and unclean on a later one, so its
rewrite may come at that later boot. The mapping is the same on both, because
the first two copies decide the vote.

10.5 Record write and compaction
--------------------------------

A record write takes a new spare table and writes it with the current sequence
number plus one into the lowest blank slot above the highest slot that is not
blank in the active sector, copies 0, 1 and 2 in order, each as a program
command with verify. The record is committed when all three copies end OK. A
copy that fails abandons the slot and the record is written again in the next
slot. After the commit the CAM shadow of the bank is written and swapped,
which invalidates the line buffers of that bank.

When the active sector has no blank slot left, the write compacts the log
into the other sector in the following steps.

1. The other sector is erased with verify by an erase command on that
   physical sector.
2. When the trim unit has a table in use (``use_valid``), the trim area of
   the other sector is written with that table and the sequence number of
   the record, lines 192 to 197 in order. Without a table in use the trim
   area is left blank.
3. The record is written into slot 0 of the other sector as above. A copy
   that fails moves it to the next slot of that sector.

The other sector becomes active when the record commits. The log therefore
never ends, and a sector left by a compaction keeps its log until the next
compaction erases it. A failed erase or trim line, or a record that finds no
slot in the other sector, ends the write with a record error and without a
commit, and the old sector stays active. The table in use and the record are
taken when the write starts and kept to its end.

The erase of a compaction is made only when it cannot remove records that a
later boot may need in place of the chosen record. This applies to every
compaction: a compacting record write, a store, a boot rewrite that compacts
and the boot's finish of a cut compaction (section 10.4). The erase is made
when any of the following conditions holds.

1. The active sector holds a whole record in any slot, as found by the boot,
   or a record committed since the boot.
2. The active sector holds a stable record in any slot, as found by the
   boot (section 10.4).
3. Every slot of the active sector is blank, as on a blank part.
4. The other sector held no accepted record when the boot read it, or the
   boot passed it over or erased it in step 4.

Otherwise the write ends at once with the record error, before the erase. A
stable slot is accepted on every boot (section 10.4), and a whole slot is too,
since at most one of its copies can be torn. The erase only ever removes the
other sector. Under condition 1 or 2 every boot still takes a record of the active
sector, and under condition 3 or 4 the other sector holds nothing that could
stand in for the chosen record, so nothing is lost. Without any of the four, a
record with a torn or blank copy may be accepted on one boot and rejected on
the next, and the erase would remove the older records that stand in for it.
Cell drift that leaves one corrected bit in a copy of the newest record
therefore does not stop the compaction. A write that gave up a slot of the old
sector before it compacts takes the current sequence number plus two, since
the abandoned slot can still be read with the number plus one.

The record store is busy during the boot and during a write, and it refuses
a write while it is busy or the bank is not ready. The record error flag stays
set until reset. While it is set, the bank takes no user program or erase
command: a start gets PSLVERR, and a command not yet taken by the engine ends
ABORTED. A failed write or rewrite can leave a slot that a later boot resolves
either way, so data written meanwhile could land under a mapping that does not
survive. Host reads and further record writes continue, and a record write
that commits clears the doubt because its slot is the highest. The next free
slot moves above an abandoned slot even when the write later fails.

A full active sector whose newest record (slot 63) has a torn copy 2, or a
torn copy 1 that the vote accepts, boots with the new mapping and compacts it
into the other sector with the chosen number plus two, without the record
error, because the records below it are whole. When the vote rejects the torn
slot 63, the boot takes slot 62 and compacts its record the same way. Either
way the bank can program, erase and repair after that boot. The compaction is
a boot rewrite and commits before ``bank_ready`` rises, so no user command
runs under a mapping that a later boot could reverse. A stable slot below the
chosen record allows the compaction in the same way when the chosen record
itself is not stable.

A full newer sector with no whole or stable slot and no copy 2 written ends
the boot without the record error. The boot passes it over and keeps the
mapping of the other sector (section 10.4), or, when the other sector holds no
accepted record, compacts the chosen record under condition 4.

One case still ends every boot with the record error. It is a full active
sector with no whole or stable slot in which some copy 2 is written, while the
other sector holds an accepted record. Resets, failed copies and correctable
drift alone cannot leave it, because a written copy 2 means that copies 0 and
1 completed with verify, which makes the slot stable. Every slot whose copy 2 is written needs a further fault, a copy
0 or 1 that has lost its program-verify margin in two or more cells (a
retention or disturb fault) or a read that ends with an error status. The boot neither passes that sector
over nor erases the other one, because either could remove the only copy of a
committed mapping.

10.6 Store
----------

A store command (``cmd_store`` with ``cmd_valid`` from the register block, in
test mode) is a compaction of the current state. The trim area of the other
sector receives the table in use, and slot 0 receives the current spare table
with the next sequence number, whatever the command's table holds. It commits,
ends and fails as a compacting record write does, including the record error
before the erase when none of the conditions of section 10.5 holds. The
register block refuses a store when the bank has no table in use, when that
table fails the table rules, when the store is busy and when the bank is not
ready.

10.7 Outcomes of a reset during a record write
----------------------------------------------

The following table gives the active sector and the mapping after a reset in
each phase of a record write, a compaction or a store. Old means the sector
that was active and the table of its last committed record.

================================  ==============  ====================================================
Reset during                      Active sector   Mapping after the next boot
================================  ==============  ====================================================
copy 0 of an appended record      old             old, the slot fails the vote or reads blank
copy 1 or copy 2, appended        old             old or new, made final by the boot rewrite
copy 1 or copy 2, appended in     new or old      old or new, compacted by the boot into the new
the last slot                                     sector with the chosen number plus two. A torn
                                                  copy 2 that reads clean leaves the old sector
                                                  active until a boot reads it unclean.
CAM swap after the commit         old             new
compaction erase                  old             old
compaction trim area, copy 0      old             old, the old trim table is loaded and the other
or copy 1                                         sector is erased at boot
compaction trim area, copy 2      old or new      old. When the new trim word is taken, the boot
                                                  finishes the compaction into the new sector,
                                                  otherwise it erases that sector
copy 0 of the compaction record   new             old, the boot finishes the compaction with it
copy 1 of the compaction record   new             old with the compaction finished by the boot, or
                                                  new with the record rewritten into slot 1
copy 2 of the compaction record   new             new, rewritten into slot 1 when not clean
CAM swap after a compaction       new             new
================================  ==============  ====================================================

The compaction rows assume that the old sector holds a trim area and that
the compaction writes one with a table that passes the table rules. Without
a table in use the new trim area stays blank, and a cut in copy 0 or copy 1
of the record that the vote rejects leaves the old sector active with the
other sector erased at boot.

Boot rewrites that are each cut in turn can fill the new sector of a cut
compaction. When the compaction record was cut after its copy 1 completed,
its slot is stable, and the next boot compacts the new mapping back into the
old sector (section 10.5). When it was cut in copy 1 and the vote accepts it,
no slot is whole or stable, and the next boot passes the new sector over
(section 10.4): the old sector becomes active with the old mapping, and the
new sector is erased before ``bank_ready`` rises. When that boot takes the
trim word of the new sector, it finishes the compaction into that sector with
the old mapping instead, and the new sector becomes active.

A store follows the compaction rows with its own table in the trim area. When
a store is cut in the third copy of its trim area or later, the next boot
loads the stored trim table when it takes the new trim word, even though the
record did not commit, because the trim areas are read before the logs. That
boot finishes the store with the current mapping, so later boots load the
stored table too. A boot that does not take the word erases the area, so it
and later boots load the older table.

11 Registers
============

The register map, with every field, reset value, access code and refusal, is
given in the document Registers, which is generated from the one source of the
map together with the C header for software.

11.1 Masters
------------

The register file has two masters, the APB4 port and the register bridge of
the test access port (section 13.2). Each master's request is registered
before it is decoded, and one request is decoded, checked and carried out per
system clock cycle, in its access cycle. The following table gives the cycles
of an APB transfer whose setup phase is cycle S.

=====  ===================================================================
Cycle  Action
=====  ===================================================================
S      setup phase, the request is registered at its end
S + 1  first access cycle, PREADY low, the request is carried out
S + 2  second access cycle, PREADY high with PRDATA and PSLVERR
=====  ===================================================================

The write edge of a transfer is the clock edge at the end of cycle S + 1. A
register written by the transfer shows its new value from cycle S + 2, and a
read returns the value held in cycle S + 1.

The bridge holds its request until it is taken. The request is registered at
the end of the first cycle, from the cycle in which it is raised, that is not
an APB setup phase, and it is taken and carried out in the next cycle, which is
never the first access cycle of an APB transfer. Its write edge is the end of
that cycle, and its result is returned to the bridge in the cycle after the
take. Because an APB transfer has one setup phase in three cycles, a bridge
request is taken in the first or second cycle after it is raised. No bridge
request is taken while the system domain is in reset, and a request
that waits through a reset is registered in the first cycle after it and taken
in the second.

A bridge access never changes PRDATA or PSLVERR.

11.2 Host settle errors
-----------------------

A host read that ends with a settle error is counted in SETTLE_ERR_COUNT,
leaves the host byte address of the word read in SETTLE_ERR_ADDR and sets
HOST_SETTLE in IRQ_RAW, in the same way as the ECC log counts corrected reads.

11.3 Record table check
-----------------------

A record write start from REC_CTRL is refused when REC_TABLE fails the
acceptance test of a record (section 10.1), so a test-mode record write never
commits a table that a later boot rejects. A refused start writes nothing,
and REC_STATUS keeps the result of the previous write.

12 Requests that meet
=====================

The following table gives the outcome wherever two requests can meet on one
address or resource.

=============================================  ===========================================================
Requests                                       Outcome
=============================================  ===========================================================
host read and any client read, one bank        host first, the client read follows
host read and another client's pair, one bank  the pair completes first (BCH mode, section 17.4)
code change between two reads of a host pair   second line read at the new code after its settle (section 17.4)
host read and client code change               code returns to nominal first, client settles again later
host read and erase pulse                      pulse suspended, read served, pulse resumed
host read and program pulse                    read waits for the end of the pulse
host read and CAM swap of that bank            read uses the mapping in force at its strobe
user command and CAM swap of that bank         command uses the mapping in force when taken
line fill and invalidation of that bank        fill dropped, data still returned
record write and user command, one bank        command waits for the whole write, ABORTED on error
store and record write, one bank               the first taken runs to its end, repair first in one cycle
band change during a compaction or store       trim table and record kept as taken at the start of the write
band change during a boot log pass             both logs read at the codes sampled when ``boot_go`` was seen
relocation and user command to that sector     command waits until the relocation ends
relocation and scan start of that sector       scan start refused (PSLVERR)
manual repair start and automatic issue        manual start first
user command to a busy or not-ready bank       PSLVERR, no command
two banks                                      independent, no ordering between them
APB and bridge access, one cycle               APB first, the bridge registered in the next cycle free of an APB setup phase
APB and bridge access, one register            the bridge access sees the result of the APB access
REC_TABLE write, record start next cycle       start checked against the written table
REC_MODE write and record start, one edge      the record carries the earlier mode (section 17.3)
counter clear and its event, one cycle         count restarts at 1
bridge command refused                         bridge status REFUSED, where APB gets PSLVERR
register scan start and patrol scan            patrol scan aborted, register scan runs next, patrol retries the sector
register scan start and patrol request         request dropped, patrol retries the sector, not counted
patrol scan and repair candidate or hold       sector skipped or scan delayed (section 14.1)
patrol request and hold of its sector          request dropped untaken, not counted, sent again after the hold (section 14.1)
relocation swap of the patrol-scanned sector   scan ABORTED, counted retry after the hold (section 14.1)
patrol scan and host read, one bank            host read first at read granularity, scan continues
patrol scan and user program or erase          pulse on the scanned sector aborts the scan (counted retry), other sectors run alongside
register ABORT and patrol scan                 no effect on the patrol scan
patrol disabled during its scan                patrol scan ended ABORTED, not retried
patrol event and clear of its register         event kept
release write in the cycle of a scan end       end wins, DONE, SCAN_DONE and the held results stay set
register scan start while results are held     start accepted, results released and DONE cleared, the new scan runs
patrol request due while results are held      no request, PATROL_STATUS.HELD set, request after the release, skips go on
band change and NOMINAL_REF write, one cycle   both take effect on that edge, the codes follow both
trim table write and band change, one cycle    both apply
TRIM_CTRL.ENABLE rise and sample, one cycle    the sample sets the band directly
band change and scan start                     scan uses the codes in force at its start, the new ones when the change is on the same edge
band change during a store                     store keeps the codes sampled at its start and writes the table in use at its start
clamp and clear of its CLAMP flag, one cycle   flag kept
read and clear of one counter, one cycle       count 1
read and counter read, one sector, one cycle   either count returned (section 16.1)
crossing with a full refresh queue             not queued, the next read of the sector tries again
crossing and removal of its sector, one cycle  removal first, then the crossing may queue it again
queue take and removal of the head, one cycle  order free, the refresh runs or the entry leaves
manual start and refresh queue head            manual start first, the head waits
issuable candidate and refresh queue head      candidate first
refresh and candidate of the same sector       refresh DROPPED, candidate kept
refresh double error and a valid candidate     candidate kept, no new candidate
refresh and user command to that sector        command waits until the refresh ends
refresh and scan start of that sector          scan start refused (PSLVERR), the patrol as in section 14.1
refresh swap of the patrol-scanned sector      scan ABORTED, counted retry after the hold (section 14.1)
=============================================  ===========================================================

13 Test access port and register bridge
=======================================

13.1 TAP controller
-------------------

The TAP controller has the sixteen states of IEEE 1149.1 and a 4-bit
instruction register. Capture-IR loads 0001. Test-Logic-Reset selects IDCODE.
Shift-IR and Shift-DR shift from ``tdi`` towards ``tdo``, least significant bit
first, and ``tdi`` enters at the top bit of the selected register. ``tdi`` and
``tms`` are sampled on the rising edge of ``tck``. ``tdo`` and ``tdo_en``
change on the falling edge. ``tdo_en`` is high only in the Shift-IR and
Shift-DR states, and ``tdo`` is low while ``tdo_en`` is low. ``trst_n`` low
clears ``tdo`` and ``tdo_en`` at once, with ``tck`` running or stopped and from
any start state.
Update-IR and Update-DR take effect on the falling edge of ``tck`` in those
states.

The following table gives the instructions. Every code not listed selects
BYPASS.

=====  ============  =====  ==========================================================
Code   Instruction   Bits   Data register
=====  ============  =====  ==========================================================
0x1    IDCODE        32     identification, parameter IDCODE_VALUE, default 0x0C0BA001
0x8    REG_ACCESS    43     register request and result (section 13.2)
0x9    STATUS        32     system state snapshot (section 13.3)
0xF    BYPASS        1      captures 0
=====  ============  =====  ==========================================================

Bit 0 of IDCODE_VALUE must be 1.

13.2 REG_ACCESS
---------------

The REG_ACCESS register shifts a request as {write, address, data}. Bits
[31:0] hold the write data, bits [41:32] the word address (PADDR bits 11:2)
and bit 42 the write flag. Update-DR hands the shifted request to the system
domain. A request stays in flight from its Update-DR until a Capture-DR would
return a status other than BUSY, and a request that is handed over while the
previous one is in flight is ignored.

A read of word address 0x3FF (byte address 0xFFC, unmapped) is never handed
over, whatever its data bits hold. It only fetches the result, so the next
Capture-DR returns the result of the last request that was handed over, or
BUSY while that one is in flight. A master that only wants a result shifts
{write 0, address 0x3FF, data 0}.

Capture-DR loads the result of the previous request. Bits [31:0] hold the read
data (0 after a write, a refusal or BUSY) and bits [33:32] the status given
below. Bits [42:34] capture 0.

=====  ==========  ==============================================================
Code   Status      Meaning
=====  ==========  ==============================================================
0      DONE        the request was carried out, read data valid
1      BUSY        the request is still in flight, capture again later
2      REFUSED     the request was refused, where APB would get PSLVERR
3      SYS_RESET   the request was not carried out, the system domain was in reset
                   or its banks were loading their records
=====  ==========  ==============================================================

A Capture-DR returns a status other than BUSY when the rising edge of ``tck``
that enters Capture-DR comes at least four ``tck`` periods and at least 12
``clk`` periods after the falling edge of ``tck`` in the Update-DR of the
request. The bound holds while the register side never leaves a bridge request
waiting for more than one cycle, as the APB rule of section 12 gives. Before
any request the capture returns DONE with data 0. After a TCK reset it
returns what section 13.4 gives.

A bridge request is a register access with all byte strobes, and every rule of
the register map applies to it as to APB: test mode, TEST_LOCK, read-only
fields and the refusals of command starts. The bridge is a second master of the
register file. When an APB setup phase and a bridge request fall in the same
cycle, APB goes first and the bridge request is registered at the end of the
next cycle that has no APB setup phase and taken in the cycle after it. Step log reads return the same data as over APB.

13.3 STATUS
-----------

The STATUS register captures a snapshot of the system domain. Bits [11:0] equal
the STATUS register of the register map (bank ready, engine busy flags, test
mode, test lock, scan busy and patrol activity). Bit 12 is set while the
system domain is in reset or a bank loads its records, and bits [31:13]
capture 0. The snapshot is taken in one ``clk`` cycle and is at most seven
``tck`` periods plus four ``clk`` periods old when it is captured. After a TCK
reset the register captures 0x0000_1000 until the first snapshot arrives.

The snapshot crosses by a handshake of its own that runs all the time, also
while the system domain is in reset. Each new snapshot is requested as soon as
the previous one has arrived in the TCK domain, so the bound covers one round
trip through two synchronizers in each direction.

13.4 Crossing and resets
------------------------

The request crosses from the TCK domain by a toggle, with its data held stable
from the toggle until the acknowledge toggle returns. The request toggle
passes a three-flop synchronizer and the acknowledge toggle a two-flop one.
The result crosses back with the acknowledge and is held from the
acknowledge until the next request. The constraints bound every data
crossing by one ``clk`` period. The system domain judges a request in the
cycle in which its toggle arrives, at most five ``clk`` periods after the
Update-DR. It treats the cycles in which ``rst_n`` is low, the five ``clk``
cycles after ``rst_n`` rises and the time in which it sees the TCK domain in
reset as reset. A TCK reset clears the request toggle at once, and the system
domain sees the reset before it sees the toggle move.

The following table gives what each reset does to the bridge.

=========================================  =====================================================
Event                                      Outcome
=========================================  =====================================================
system reset, no request in flight         no request and no acknowledge are made, and the
                                           previous result stays
system reset, request in flight            the request completes on the TCK side with SYS_RESET
                                           unless the system domain had returned its result
                                           before the reset, and it is never carried out after
                                           the reset (it may have been carried out before)
request arriving while the system is in    completes with SYS_RESET, not carried out
reset or in the five ``clk`` cycles after
request arriving while a bank loads its    completes with SYS_RESET, not carried out
records
TCK reset, no request in flight            no request is made
TCK reset, request in flight               the request is carried out at most once, and the
                                           first capture after the reset returns DONE with data 0
                                           or the result of that request
both resets together                       no request and no acknowledge are made
=========================================  =====================================================

An Update-DR within five ``clk`` periods after ``rst_n`` rises may complete
either way. An Update-DR less than four ``tck`` periods and 12 ``clk`` periods
after ``trst_n`` rises can be ignored, because a request from before the TCK
reset may still be in flight. A conforming sequence needs more than that to
load REG_ACCESS after a reset. Neither reset disturbs the traffic of the other
domain. A system reset never waits for the TCK side, so ``tck`` may be stopped
at any time.

A result counts as returned once the system domain has moved its acknowledge
toggle. The reset then leaves the toggle and the result in place, so the next
capture returns that result with DONE even when ``tck`` was stopped across
the reset and the TCK side had not yet seen the acknowledge.

The register side of the bridge may leave a request waiting longer than
section 11.1 gives, as a unit bench of the bridge does. Such a wait only
lengthens the time in flight: the bounds of section 13.2 and of the paragraph
above stretch by it, and every outcome of the table still holds. A request
from before a TCK reset can then still run on the system side when the next
Update-DR comes. If that request set the request toggle high (the first, third
and so on after a TCK reset), the reset moves the toggle and the Update-DR is
handed over. The old request then completes without an acknowledge and is
carried out at most once, the new one is carried out exactly once with its own
data after it, and the first capture after the new one completes returns its
result. Otherwise the reset leaves the toggle in place and the Update-DR is
ignored: it is never carried out, and captures return DONE with data 0 until
the next request is handed over. No Update-DR is acknowledged with the result
of the old request.

14 Patrol
=========

14.1 Operation
--------------

The patrol runs margin scans of logical sectors in idle time. Each bank has a
range of sectors (PATROL_RANGE) and a cursor that starts at the first sector of
the range when ENABLE is set. Only a write that changes ENABLE from 0 to 1
starts a round, and a write that keeps it set leaves the round and a running
scan alone. The ranges are taken at the start of each round,
and a range whose FIRST is above its LAST is empty. A round ends when both
cursors have passed the last sector of their range, and the next round starts
at once at the first sectors again. Each round end sets PATROL_DONE in IRQ_RAW
and counts in PATROL_ROUNDS. When both ranges are empty, no round ends and
PATROL_STATUS.ACTIVE reads 0.

A scan of the cursor's sector of a bank is requested when the patrol is
enabled, no register scan is pending or running, the results of a register
scan are not held, no patrol scan is pending or running, the bank is ready and the bank has had no host transfer for
IDLE_THRESHOLD cycles (START_NOW skips this wait). The engine takes the scan
no earlier than IDLE_THRESHOLD cycles and no later than IDLE_THRESHOLD + 8
cycles after the last host transfer to the bank, when nothing else holds it
back. With START_NOW it takes the first scan of a round within 8 cycles of the
write that sets ENABLE. When both banks can start, the bank that did not have
the last patrol request goes first, and after a system reset bank 0 goes
first. Once a scan runs, host reads to its bank are served
between scan reads with the latencies of section 4.2, and the scan continues.
A patrol scan uses the votes of PATROL_CTRL at its request and the margin
limits of BIST_LIMIT. Its results appear in the BIST registers with
BIST_STATUS.PATROL set.

A sector that is the repair candidate of its bank is skipped for this round.
The candidate check is made in every cycle in which the cursor rests on the
sector and no patrol scan of the bank is pending or running, so a sector that
becomes a candidate while its scan or its retry waits is skipped too. A
sector that a relocation or a refresh holds is skipped in the same way from
the cycle in which the cursor moves onto it until the first scan of it is
requested. A skip costs one cycle and needs neither the idle wait nor a ready
bank.

Once the first scan of the cursor's sector has been requested, a hold no
longer skips the sector. No scan of a held sector is requested, and the
patrol waits until the engine releases the sector, however long the hold
lasts. This applies to every case in which a hold meets a requested sector:

- A request whose sector comes under a hold before the engine takes it is
  dropped and is not counted as a retry. The sector is requested again under
  the rules above once the hold has ended.
- A scan of the sector that the swap of a relocation or a refresh aborts ends
  ABORTED and is a counted retry (section 14.2), for relocation and refresh
  alike. The retry is requested under the rules above once the hold has
  ended, and it scans the sector at its physical place after the swap.

For the patrol a hold ends one cycle after the engine releases the sector, so
no scan of the sector is requested in the cycle of the release. A refresh
that ends UNCORRECTABLE makes its sector the repair candidate of its bank in
the cycle after the release, and the retry of that sector is skipped rather
than run on the spare that the refresh left it on.

While the patrol waits, the candidate check goes on, so a sector that has
become the repair candidate of its bank before the hold ends is skipped. A
request is made only in a cycle in which the sector is neither held nor the
candidate of its bank. Scans of the other bank go on during the wait. The
retry count of the bank is kept from the end of the aborted scan until the
cursor moves, and PATROL_STATUS.RETRY shows it while PATROL_STATUS.BANK names
that bank.

A read that the aborted scan has presented to the bank is taken and drained
before the scan ends (section 8.4), and the repair engine goes ahead of it, so
the aborted scan can end after the release. On a bank with no host read,
program or erase meanwhile, and with a margin code that settles, the aborted
scan ends and its retry is counted no later than E + V(R + 1) + R + 8 cycles
after the release. E, R and V are as in section 4.2, with V the vote count of
the aborted scan. With START_NOW set and the bank ready, the retry is
requested at most 2 cycles after the later of the end of the aborted scan and
the release, when nothing else holds it back.

Three cases of the wait have outcomes of their own:

- When the hold ends in the cycle in which the sector becomes the repair
  candidate of its bank, the sector is skipped. A candidate that appears
  after the retry has been requested does not stop the scan.
- A register scan start while the patrol waits is accepted, except a logical
  scan of the held sector, which is refused (PSLVERR). The patrol then waits
  for the register scan and the release of its results as well, with the
  cursor and the retry count kept, and requests the retry once both the hold
  and the results have been released.
- Clearing ENABLE while the patrol waits aborts nothing, because no scan is
  pending or running, and the sector is not retried. The next write that
  sets ENABLE starts a new round at the first sectors with the retry counts
  cleared.

The patrol leaves BIST_STATUS.BUSY, BIST_STATUS.DONE and SCAN_DONE to register
scans, and the end of a register scan holds its results for software. From
the cycle in which DONE rises until the release, no patrol scan is requested
and nothing changes the fields WEAK, PATROL, STATUS, LOG_COUNT and PSECT of BIST_STATUS, the edge,
margin and count registers or the step log. The results are released by any
of the following:

- a write of 1 to BIST_STATUS.DONE, which clears DONE,
- a write of 1 to IRQ_RAW.SCAN_DONE, which clears the interrupt bit,
- an accepted register scan start, which clears DONE as before,
- a system reset.

A register scan end in the cycle of a release write wins, as events do in
IRQ_RAW, so DONE, SCAN_DONE and the hold stay set. PATROL_STATUS.HELD reads 1
while the patrol is active and the results are held. Skips of repair
candidates and of sectors under relocation go on while the results are held,
because a skip needs no scan. From the cycle after the release the patrol
requests scans under the rules above. The idle wait counts from the last host
transfer as usual, and with START_NOW the engine takes the next patrol scan
within 8 cycles of the release write.

14.2 End of a patrol scan
-------------------------

The following table gives what the patrol does at the end of each scan. The
retry count is kept per bank and cleared when the cursor moves. A scan that
the swap of a relocation or a refresh aborts ends ABORTED, and its retry waits
for the hold to end (section 14.1).

=========================================  ==================================================
End of the scan                            Patrol action
=========================================  ==================================================
OK, not weak                               next sector
OK, weak                                   WEAK_SECTOR interrupt, PATROL_WEAK and PATROL_MARGIN
                                           updated, candidate of kind SCAN_WEAK with
                                           AUTO_REPAIR set, next sector
UNCORRECTABLE                              candidate of kind SCAN_UNCORRECTABLE, next sector
aborted by a register scan start           same sector later, not counted as a retry
ABORTED or SETTLE_TIMEOUT otherwise        same sector again while fewer than RETRIES retries
                                           have been made, else PATROL_SKIP updated and
                                           next sector
=========================================  ==================================================

A register scan start while a patrol scan is pending or running is accepted.
A pending patrol scan is dropped at once. A running one is aborted and ends
with ABORTED, and the register scan is handed to the engine when the patrol
scan has ended. If the running scan ends with another status before the abort
reaches the engine, the patrol acts on that status as the table gives. A
patrol request whose sector comes under relocation before the engine takes it
is dropped in the same way and waits for the hold to end (section 14.1).

The register ABORT bit has no effect on a patrol scan, nor on a register scan
that waits behind one. Clearing ENABLE ends a
patrol scan that is pending or running, and the sector is not retried. A weak
result of a scan that ends after ENABLE was cleared still updates PATROL_WEAK.
An event in the cycle of a clear of PATROL_ROUNDS, PATROL_WEAK.VALID or
PATROL_SKIP is kept, as in IRQ_RAW.

15 Temperature trim
===================

15.1 Operation
--------------

The sense reference codes that suit a cell array drift with temperature. The
trim unit follows the samples of the temperature sensor (section 2.7), places
them in one of eight bands for each bank and offsets the codes of the bank by
the entry of its band in the bank's trim table. One unit serves both banks,
and each bank has a band of its own.

The trims of a bank are applied when all of the following hold:

* TRIM_CTRL.ENABLE is set (its reset value is 1).
* The bank has a table in use. It has one when a valid table was loaded from
  its trim area at boot, or when one of its TRIM_TABLE registers was written in
  test mode. The first such write makes the registers the table in use until
  reset. The other entries keep their values, which are 0 on a blank part.
* A sample has set the band since the trims became active.

Otherwise the codes of the bank are the untrimmed codes of release 1.0.
TRIM_STATUS.ACTIVE shows the banks whose trims are applied.

15.2 Trim table
---------------

A table holds one entry for each band b from 0 to 7. The following table gives
the fields of an entry.

=========  =====  ============================================================
Field      Bits   Description
=========  =====  ============================================================
BOUND      8      highest sensor code of band b, unused for band 7
READ       5      offset of the nominal code, -16 to +15 reference steps
PV         5      offset of the program-verify code, -16 to +15 steps
EV         5      offset of the erase-verify code, -16 to +15 steps
=========  =====  ============================================================

A table is accepted only when BOUND[0] < BOUND[1] < ... < BOUND[6] and every
band, applied to the reset values of the code registers (NOMINAL_REF 128,
PV_OFFSET 16 and EV_OFFSET 16), needs none of the clamps of section 15.4. A
table that breaks these rules is rejected at boot and refused by a store. A
test-mode write to TRIM_TABLE is not checked, and the store of section 15.6
then refuses the table.

15.3 Band selection
-------------------

The band of a sample s is the number of bounds b from 0 to 6 with s greater
than BOUND[b]. The first sample after reset sets the band of each bank
directly, without hysteresis or dwell. So does the first sample after the
trims of a bank become active, which happens when its table is loaded at
boot, at its first test-mode table write and when ENABLE changes from 0 to 1.

Every later sample is compared with the bounds moved by TRIM_HYST. Let u be
the number of bounds with s greater than BOUND + TRIM_HYST and d the number
with s greater than BOUND - TRIM_HYST, where the sum saturates at 255 and the
difference at 0.
The band rises to u when u is above the band and falls to d when d is below
the band. Otherwise it stays. The band of a bank changes at most once in
TRIM_DWELL cycles, counted from its last change, and a direct set counts as a
change.

Let cycle t be the cycle in which ``temp_valid`` is high. TRIM_SAMPLE and
SEEN take the sample, and STALE clears, from cycle t + 1. A band change or a
direct set that the sample makes takes effect from cycle t + 4, and the
effective codes that follow it from cycle t + 5. The hysteresis decision is made again in every cycle
against the last sample, so a change that the dwell holds back is made when
the dwell ends, unless STALE is set. A direct set may follow a change sooner
than TRIM_DWELL, and it starts the dwell again. The trims of a bank go
untrimmed on the edge of the event that makes them active (table loaded,
first test-mode table write, ENABLE set), and the first sample whose
``temp_valid`` is in that cycle or later sets the band directly. A change of
TRIM_HYST or of a bound reaches the decision two cycles later.

When no sample has arrived for TRIM_STALE cycles, counted from the last
``temp_valid`` or from reset, TRIM_STATUS.STALE is set in cycle
t + TRIM_STALE + 1 (or TRIM_STALE + 1 cycles after reset) and its rise sets
TRIM_STALE in IRQ_RAW. The bands are held while STALE is set. The next sample
clears STALE and is treated with hysteresis. TRIM_STATUS.SEEN is set by the
first sample after reset, and TRIM_SAMPLE holds the last sample.

15.4 Effective codes
--------------------

Each bank has four effective codes, which TRIM_EFF shows. The following table
gives them from the code registers and the entry e of the current band.
Saturation keeps a code in 0 to 255, and the division is rounded down.

=================  ==================================  ==========================================
Code               Untrimmed                           Trimmed
=================  ==================================  ==========================================
nominal            NOMINAL_REF                         NOMINAL_REF + e.READ, clamped to 2 to 254
program verify     NOMINAL_REF + PV_OFFSET, saturated  NOMINAL_REF + PV_OFFSET + e.PV, saturated,
                                                       at least nominal + 1
erase verify       NOMINAL_REF - EV_OFFSET, saturated  NOMINAL_REF - EV_OFFSET + e.EV, saturated,
                                                       at most nominal - 2
blank check        NOMINAL_REF - EV_OFFSET / 2,        nominal - (nominal - erase verify) / 2
                   at least 0
=================  ==================================  ==========================================

The clamp of the nominal code to 2 to 254 and the two limits against the
nominal code are clamps. Any clamp that acts sets the CLAMP flag of the bank
in TRIM_FLAGS, which stays set until software clears it, and its rise sets
TRIM_CLAMP in IRQ_RAW. Saturation alone is no clamp. The codes are formed
again in every cycle, so a clamp that still acts sets the flag again in the
cycle after a clear, and a clear in the cycle of a clamp leaves the flag set.
Such a clear counts as a new rise and sets TRIM_CLAMP in IRQ_RAW again.

The effective codes are registered in the trim unit and load on the clock
edge after the change they follow, so that the code registers, the band and
the table entry in front of the code adders are all flops. The following table
gives the edges for a change on edge E0, which is the write edge (section
11.1) of NOMINAL_REF, PV_OFFSET, EV_OFFSET, TRIM_CTRL or a TRIM_TABLE entry,
the edge on which a bank's band changes or is set directly, or the edge on
which a boot load takes a table.

=====  =========================================================================
Edge   Action
=====  =========================================================================
E0     the register, the band or the table changes, and the change-pending flag
       of each bank that the change can move is set
E1     the effective codes and TRIM_EFF load the new values, and the flag clears
=====  =========================================================================

The change-pending flag of a bank is set by a write of NOMINAL_REF or
TRIM_CTRL, by a TRIM_TABLE write of that bank, by a boot load of its table and
by a change of its band or of whether its band has been set. It is not set by
PV_OFFSET or EV_OFFSET, which do not move the nominal code. While the flag is
high the fast path of the bank is off and no host read whose address phase
follows E0 is strobed. From E1 at the latest the applied code is compared
with the new nominal code
(section 6.2), so a host read that missed in the cycle after E0 waits until
the sequencer has settled at the new code, and one whose address phase ends
on E0 is strobed at the old code. A host read that meets the flag can wait
one cycle longer than the rows of section 4.2 for a code that is not nominal,
and the bound of a held read with one change of the nominal code is then
at most 2 x (SETTLE_TIMEOUT + RD_WAIT) + 1 cycles.

15.5 Codes of running operations
--------------------------------

Program and erase commands, record writes, compactions, the boot load of the
log, relocation copies and margin scans take their codes at their start and
keep them to their end. A record write, compaction, store or relocation copy
takes the effective codes of the cycle after the clock edge of its start, so a
band change on the edge before its start is taken and one on the start edge
reaches the next operation, and every program, erase and verify of the
operation uses them. A program or erase command from the registers takes the
effective codes of the cycle before the engine accepts it, so a band change on
the edge before that cycle or later reaches the next command. The boot takes its codes for the log passes after the wait of
section 10.4, and a boot clear or rewrite takes the codes in force at each of
its commands. A band change during such an operation reaches the next one.
Host reads always use the effective nominal code in force.

The waits of section 4.2 hold with one band change in the data phase of a
host read. A band change moves the codes of its bank as a NOMINAL_REF write
does and falls under the rows for a code that is not nominal. Because
TRIM_DWELL is at least 256 cycles and exceeds one settle span plus RD_WAIT + 3
(E + R + 3, which is 122 cycles with the 200 ns settle of the macro,
SETTLE_MIN at most 85 and RD_WAIT at most 31), no host read meets a second
band change of its bank. With a larger SETTLE_MIN the bound holds while
E + R + 3 stays below TRIM_DWELL.

15.6 Trim areas and store
-------------------------

Physical sectors 264 and 265 of each bank each hold a log and a trim area, and
the trim area keeps the table of the bank (section 10). At boot each bank
reads its trim areas first, then waits for a sample for at most TRIM_STALE
cycles, and then loads its log at the effective codes.

A store, started by REC_CTRL.STORE in test mode, is a compaction of the log
that writes the table in use into the trim area. It is refused when the bank
has no table in use, when that table breaks the rules of section 15.2, while
the record store is busy or the bank is not ready, and in every other case in
which a record write start is refused. It ends as a record write does, with
REC_STATUS and the RECORD_DONE and RECORD_ERROR interrupts. The table written
is the table in use at the start of the store. REC_STATE.ACTIVE gives the
information sector that holds the log.

15.7 Registers
--------------

The trim registers form the TRIM block of the document Registers. TRIM_CTRL,
TRIM_HYST, TRIM_DWELL and TRIM_STALE hold the settings, and a write that
leaves TRIM_DWELL or TRIM_STALE below 256 is refused with PSLVERR (REFUSED on
the register bridge). TRIM_TABLE can be read at any time and shows the table
in use, or 0 without one. A write to it is refused while test mode is off.
TRIM_STATUS, TRIM_SAMPLE and TRIM_EFF are read only, and TRIM_FLAGS.CLAMP is
cleared by writing 1, where a clamp in the cycle of the clear keeps the flag.

16 Read-disturb counters and refresh
====================================

16.1 Counting
-------------

Each bank has one counter for each of its physical sectors 0 to 263, the main
sectors and the spares. The information sectors 264 and 265 are not counted.
Every cycle in which ``fm_rd_strobe`` of a bank is high counts one read of the
physical sector in ``fm_addr[17:9]`` of that bank, whatever the client, so a
vote of 5 counts five reads. A counter word holds a 31-bit count that
saturates at 2^31 - 1 and a pending flag, which is set exactly while the
sector has an entry in the refresh queue of its bank.

A count is set to 0 by the following events:

- an erase of the sector that ends with status OK, from any issuer, in the
  cycle in which the erase ends,
- the end of a refresh of the sector (section 16.4),
- every system reset. The counters are cleared during the boot load, before
  ``bank_ready`` rises, so counts do not survive a reset.

Counts restart at every reset on purpose. Keeping them in the information
block would wear it far more than it saves, so a sector that is read fewer
than DISTURB_THRESHOLD times between two resets is never refreshed, and the
margin scans of the patrol are the guard across resets.

No read is lost when reads, counter reads and clears meet. Reads of a bank
come at most every second cycle (the macro sequencer issues a read once the
previous one is captured, and RD_WAIT 0 acts as 1), and a vote of 3 or 5
reads one sector in back-to-back reads. A clear and a read of the same sector
in one cycle leave a count of 1.

Software reads a counter through DISTURB_SEL and DISTURB_COUNT. A write of
DISTURB_SEL clears DISTURB_SEL.VALID and starts the read, and VALID rises at
most 16 cycles later with the result in DISTURB_COUNT. The count returned is
the count of some cycle between the write and the rise of VALID, so it is
exact when no read or clear of that sector falls in that window.

The bound of 16 cycles holds under any traffic of the bank and at every legal
register setting, including reads of five or more main sectors in turn at the
shortest spacing of 2 cycles. The counters of the main sectors are kept in a
RAM with one read port and one write port, so a write-back never takes a read
cycle, and a counter read or head check waits at most one cycle for a counted
read of the bank.

16.2 Refresh queue
------------------

Each bank has a refresh queue of four entries, each holding a physical sector.
When a counted read leaves a count at DISTURB_THRESHOLD or above, and the
sector has no entry, the sector is appended to the queue and its pending flag
is set. When the queue is full nothing happens, and the next read of the
sector tries again. A threshold of 0 queues no sector.

An entry leaves the queue, and the pending flag of its sector is cleared, on
the following events:

- the repair engine takes it as a refresh (section 16.4),
- an erase of its sector ends OK, or its counter is cleared at the end of a
  refresh,
- a record of the repair engine commits that moves a logical sector off the
  sector, frees it or retires it (relocation, refresh, retirement, release),
- it reaches the head while its count is below DISTURB_THRESHOLD, for example
  after the threshold was raised. It is then dropped within 16 cycles without
  a refresh, under any traffic as in section 16.1.

Each event is compared with the four entries at once, and the queue closes
the gap, keeping the order of the other entries. A taken entry leaves in the
cycle after the take, so DISTURB_QUEUE can show it for one cycle in which
REPAIR_CMD already shows its refresh. Within one cycle the
removals and clears take effect before the read of that cycle is counted.
DISTURB_QUEUE gives the number of entries of each bank, and
DISTURB_QUEUE_ENTRY gives each entry, entry 0 being the head.

16.3 Spare states
-----------------

A refresh of a sector on its main sector borrows a spare and returns, so the
spare table has a fourth state. The following table gives the states of a
spare in a record.

=====  ===============  ===========================================================
State  Name             Meaning
=====  ===============  ===========================================================
0      FREE             not in use, erased before its next use
1      MAPPED           the logical sector was repaired, its main sector is not used again
2      RETIRED          never used again
3      HOME             the logical sector is on the spare, and its main sector may be
                        used again by a refresh
=====  ===============  ===========================================================

The CAM maps a logical sector to a spare in state 1 or 3. A record is
accepted when no two spares in state 1 or 3 name the same logical sector
(section 10.1). A relocation treats a spare in state 3 like one in state 1,
so it copies from that spare and retires it.

16.4 Refresh
------------

The repair engine runs refreshes as a second kind of command, one command at
a time for both banks. A refresh comes from REPAIR_CTRL with MODE REFRESH and
a logical sector, or from the head of a refresh queue while AUTO_REFRESH is
set. The register block issues commands in this order. A manual start goes
first. A repair candidate that can be issued (AUTO_REPAIR set and its bank
open) goes next. Only then is a queue head taken, from a bank that is ready,
whose record store is idle and has no record error, the two banks taking
turns. A candidate that cannot be issued therefore never holds back a refresh
of either bank, and a bank with its record error starts no refresh.

The engine resolves the logical sector L from the spare table of the bank. A
queued main sector p gives L = p, and a queued spare j gives the logical
sector of spare j. The refresh is dropped, and ends at once with status
DROPPED, when a queued main sector has its logical sector on a spare, when a
queued spare is free or retired, and when the bank has a valid repair
candidate for L. A dropped refresh changes no counter and raises no
interrupt.

The following table gives the sequence for each place of L.

====================  ================================================================================
L is on               Sequence
====================  ================================================================================
its main sector       erase a free spare k, copy L to k, read back, record k in state 3 and swap, then
                      erase the main sector, copy k to it, read back, record k free and swap
spare j in state 3    erase the main sector, copy j to it, read back, record j free and swap
spare j in state 1    erase a free spare k, copy j to k, read back, record k in state 1 with L and j
                      free, and swap
====================  ================================================================================

A refresh takes the free spares in turn. Each bank keeps the last spare that
a refresh took, spare 7 after reset, and the next refresh takes the first
free spare after it, counting upwards and wrapping from 7 to 0. The last
spare moves to each spare taken, whether or not the refresh then succeeds with
it. A relocation still takes the lowest free spare.

A copy reads each source line at the nominal code through ECC and programs
it into the destination, except that a line of all ones is not programmed
because the erase verify has proved it blank. Each copy is followed by a
read-back. Every destination line is read at the nominal code through ECC and
compared with the source line read again in the same way. The destination
fails when a line reads with a double error or differs from the source.
Records are written through the record store as for a relocation, and each
commits before its swap, so host reads always find whole data. A spare
retired on the way is recorded in the next record the refresh writes.

At the end of a refresh that was not dropped or refused, the counter of the
physical sector that held L at the start is cleared and its queue entry, if
any, leaves the queue. When L ends on another sector that the refresh has
written, the counter of that sector is cleared in the same way. The verify
reads and read-back of the refresh's own copy would otherwise count against
the sector it has just written, and at a threshold below a few thousand reads
a refreshed sector would queue itself again. Sectors that the refresh moved
off, freed or retired leave the queue as well.

The following table gives how a refresh ends.

==========================================  ===============  ====================================================
Case                                        Status           Outcome
==========================================  ===============  ====================================================
all records committed                       OK               REFRESH_DONE interrupt, REFRESH_COUNT counts
no free spare where one is needed           NO_SPARE         REFRESH_FAILED, mapping unchanged except for spares
                                                             retired on the way, which are recorded, counter
                                                             of the source cleared
erase, program or read-back of a spare      none yet         spare retired, the next free spare taken in turn
fails                                                        as for an exhausted spare
erase, program or read-back of the main     KEPT_ON_SPARE    L stays on the spare, recorded in state 1,
sector fails                                                 REFRESH_FAILED
double error in a source line, or in the    UNCORRECTABLE    mapping as before the failing copy, FAIL_LINE
source line read again                                       set, REFRESH_FAILED, and L becomes the repair
                                                             candidate of kind SCAN_UNCORRECTABLE unless the
                                                             bank has a valid candidate
record write fails                          RECORD_ERROR     as for a relocation, REFRESH_FAILED
a read or a program or erase time-out       FAILED_READ      REFRESH_FAILED, L stays where the last committed
                                                             record put it (on spare k in state 3 when the
                                                             time-out follows the first record of a
                                                             main-sector refresh)
start refused by the engine                 REFUSED          as for a relocation, REFRESH_FAILED
dropped (above)                             DROPPED          nothing changes
==========================================  ===============  ====================================================

The fail line is the line number of the failing copy. A double error in the
copy back from spare k of a main-sector refresh leaves L on k in state 3.

REPAIR_STATUS and REPAIR_CMD show every command, relocation or refresh, and
REFRESH_STATUS, REFRESH_LAST and REFRESH_COUNT show refreshes alone.
REPAIR_DONE and REPAIR_FAILED are raised by relocations only.

16.5 Coherence and resets
-------------------------

Host reads follow the CAM throughout a refresh. From the issue of a refresh
until its end, user program and erase commands of L wait, a margin scan start
of L is refused and the patrol skips L or waits for it, as for a relocation
(sections 9.4 and 14.1).
For a refresh taken from a queue, L is held from the cycle in which the
engine takes the command.

A command ends only once every release and clear that it sent to the counters
of its bank has taken effect in the refresh queue, which the counters signal
to the engine. A queue head offered after the end of a command therefore
reflects all of them.

A reset during a refresh leaves L on a sector with whole data, on the sector
named by the last committed record (section 10.7). A reset between the two
records of a main-sector refresh leaves L on spare k in state 3, and the next
refresh of L goes home from k without a free spare. A reset during the erase
of the main sector or the copy back leaves that sector partly written, which
is harmless because a later refresh erases it first.

16.6 Wear
---------

The following table gives the erases and records of one refresh, from which
the product's DISTURB_THRESHOLD is chosen against the endurance of the array.

==================  ==============  ============  =======
L is on             Sector erases   Spare erases  Records
==================  ==============  ============  =======
its main sector     1               1             2
spare j, state 3    1               0             1
spare j, state 1    0               1             1
==================  ==============  ============  =======

The free spares share the spare erases in turn, so with F free spares each is
erased once in F main-sector refreshes. A log sector holds 64 records, and
the two log sectors are erased in turn, so each information sector is erased
once in 128 records, which is once in 64 main-sector refreshes. A sector that
is read continuously at the shortest read spacing of 2 cycles reaches the
reset threshold of 1,048,576 reads in about 4.9 ms at 425 MHz.

17 BCH read code
================

A bank can be formatted for a binary BCH code that corrects two errors in a
pair of lines. The macro is unchanged, so the codeword of this code spans lines
2k and 2k + 1 of one main or spare sector and uses the nine check cells of
each. The information sectors 264 and 265 keep the SECDED code of section 5
per line. A bank selects the code by its mode (section 17.3), and a bank
without a record in BCH mode runs SECDED.

17.1 Code
---------

The code is the binary BCH code of designed distance 5 and length 511 over
GF(2^9), shortened to 256 data bits and 18 check bits. The field is built on
the primitive polynomial p(x) = x^9 + x^4 + 1, and alpha is a root of p(x). A
field element is a 9-bit vector in which bit b is the coefficient of alpha^b.
The generator is g(x) = m1(x) m3(x), where m1(x) = x^9 + x^4 + 1 and
m3(x) = x^9 + x^6 + x^4 + x^3 + 1 are the minimal polynomials of alpha and
alpha^3, so g(x) has degree 18 and its coefficients, bit i for x^i, are
0x495C9. The minimum distance of the shortened code is 5.

The following table gives where the bits of a pair are stored. D is the
256-bit data word of the pair and C the 18 stored check bits.

==============  =======================  ============================
Bits            Line                     Cells
==============  =======================  ============================
D[127:0]        2k                       data cells 127:0
D[255:128]      2k + 1                   data cells 127:0
C[8:0]          2k                       check cells 8:0 (bits 136:128)
C[17:9]         2k + 1                   check cells 8:0 (bits 136:128)
==============  =======================  ============================

Every stored bit has a position j from 0 to 273 in the codeword polynomial
c(x). Check bit i sits at position i, and data bit i at position 18 + i, so
line 2k holds positions 0 to 8 and 18 to 145 and line 2k + 1 holds positions
9 to 17 and 146 to 273. The linear check bits P[17:0] are the coefficients of
x^18 D(x) mod g(x), where D(x) has coefficient D[i] at x^i, so that
c(x) = x^18 D(x) + P(x) is a multiple of g(x).

The stored check bits are C = P XOR BCH_MASK with BCH_MASK = 0x1FEDB. The mask
is the linear check bits of all-ones data, inverted, so an erased pair of 274
ones is the codeword of all-ones data. The decoder XORs the mask into the 18
check bits it reads before it forms the syndromes.

17.2 Decoder outcome
--------------------

The decoder is a bounded-distance decoder. With r(x) the pair read, after the
mask is removed, the syndromes are S1 = r(alpha) and S3 = r(alpha^3). Position
j is an error location when X = alpha^j satisfies
S1 X^2 + S1^2 X + S1^3 + S3 = 0, and n is the number of such positions among
0 to 273. The following table gives the outcome.

====================================================  ======================================
Syndromes and roots                                   Outcome
====================================================  ======================================
S1 = 0 and S3 = 0                                     no error, 0 bits corrected
S1 /= 0, S3 = S1^3 and n = 1                          1 bit corrected, at the root
S1 /= 0, S3 /= S1^3 and n = 2                         2 bits corrected, at the two roots
any other case                                        uncorrectable, pair returned as read
====================================================  ======================================

The outcome is thereby the unique codeword within Hamming distance 2 of the
pair read, with the number of bits that differ, or uncorrectable when there is
none. A locator root outside the 274 positions gives uncorrectable. Three or
more errors give either uncorrectable or a miscorrection to the codeword within
distance 2 of the pattern read, because the outcome depends on the syndromes
alone. A corrected pair is returned with its check bits corrected too, in their
stored form.

17.3 Mode
---------

Each bank runs in one of two modes, SECDED or BCH. In BCH mode every read
through the code, every program and every copy of a main or spare sector works
on pairs of lines with the code of section 17.1. The information sectors use
SECDED per line in both modes, so the boot load, the records and the trim areas
never depend on the mode. Sections 4 to 16 hold unchanged in SECDED mode.

The mode of a bank is carried in every record as its type (bits 127:124,
section 10.1). The following table gives the two record types.

======  ======
Type    Mode
======  ======
0xA     SECDED
0xB     BCH
======  ======

Records of release 1.0 carry type 0xA, so those parts boot in SECDED mode. The
trim word carries no mode, because a trim area cut by reset is not settled by
any rewrite.

The boot load takes the mode of a bank from the type of the chosen record of
the active sector (step 3 of section 10.4). A boot rewrite in step 5 writes
the same type, so the mode taken is the one that the rewritten record gives on
every later boot. A
bank with no accepted record runs SECDED. The mode is fixed before
``bank_ready`` rises and does not change until the next reset, so no read,
program, copy or scan of a main or spare sector ever meets a mode change.
REC_MODE.USE shows the mode in use.

Every record that a bank writes carries the mode held in REC_MODE.STORE. This
covers record writes from the registers, relocation and refresh records, boot
rewrites, compactions and stores. The boot load sets REC_MODE.STORE to the
mode in use when it chooses the record, so a bank keeps its mode until
software writes the field in test mode. A record write starts on the clock
edge on which the record store accepts it. For a start from REC_CTRL this is
the edge after the write edge of the transfer, or later when a relocation or
refresh record is accepted first. It takes the value that
REC_MODE.STORE holds before that edge, together with its table, and keeps it
to its end. A REC_MODE write on the edge before the start is therefore taken,
and one on the start edge reaches the next record. A new mode
takes effect at the next boot after a record that carries it commits. Note
that a relocation or refresh record written while REC_MODE.STORE differs from
REC_MODE.USE changes the mode at the next boot as well.

Data programmed under one mode is undefined when it is read under the other.
An erased sector reads as erased in both modes, because an erased pair and an
erased line are codewords of all-ones data (sections 17.1 and 5). Software
changes the mode of a bank in the following steps.

1. Write the new mode to REC_MODE.STORE in test mode.
2. Commit a record, by a record write of the current spare table or by a
   store.
3. Erase every logical sector of the bank.
4. Reset the system. The bank boots in the new mode.

Steps 3 and 4 can come in either order, because an erase is the same in both
modes. Free spares are erased before their next use, retired spares are never
read, and a main sector left by a spare in state 3 is erased by the refresh
that uses it again, so none of them needs an erase here.

The following table gives the mode after a reset in each phase of a record
write that changes it. It follows the mapping of section 10.7. Old is the mode
in REC_MODE.USE and new the mode in REC_MODE.STORE when the write started.

===================================  ===================================================
Reset during                         Mode at the next boot
===================================  ===================================================
copy 0 of an appended record         old
copy 1 or copy 2, appended           old or new, made final by the boot rewrite
copy 1 or copy 2, appended in the    old or new, made final by the boot compaction
last slot
CAM swap after the commit, or any    new
time before the next boot
compaction or store erase            old
compaction or store trim area,       old, whichever trim word is loaded
any copy
copy 0 of the compaction record      old
copy 1 of the compaction record      old or new, made final by the boot rewrite
copy 2 of the compaction record      new
===================================  ===================================================

A reset during a boot rewrite comes before ``bank_ready`` rises, so nothing is
written under the mode of that boot, and the next boot chooses again by the
same rules. On a boot that becomes ready with the record error the bank takes
no user program or erase (section 10.5), so no data is written under a mode
that a later boot can reverse.

17.4 Reads
----------

In BCH mode a read through the code reads a pair. The bank reads line 2k and
then line 2k + 1 of one physical sector, each with its own strobe, at the code
of the request. With 3 or 5 votes the bank reads line 2k that many times, then
line 2k + 1 as many times, and takes the per-bit majority of each line before
the decode. The decoder returns both lines with one outcome (section 17.2).
Pairs are read by host misses, by the golden pass of a margin scan and by the
source reads and read-backs of relocations and refreshes. All other reads of a
main or spare sector are single raw lines that never use the decoder. These
are the search passes of a scan, the blank-check and verify reads of program
and erase commands, and raw test reads. Such a line returns its voted data bits
with no correction and no error flags. Reads of the information sectors are
single lines decoded with SECDED.

A pair is one arbitration unit. From the first strobe of a pair until the
capture of its last read, the bank strobes no read of any other request, the
host's included, starts no program or erase pulse and resumes no suspended
erase pulse. Every read of a pair after the first is issued in the capture
cycle of the read before it, so the reads of a pair run back to back with
their strobes S cycles apart. S is RD_WAIT, or 2 when RD_WAIT is 0 or 1,
because the capture then falls in the strobe cycle and ``fm_rd_strobe`` must
be low for a cycle between two strobes (section 6.3). Single-line reads are
arbitrated as in SECDED mode. Every strobe counts in the read-disturb counter
of its sector (section 16.1), so a pair with V votes counts 2V reads.

A raw test read of a main or spare sector returns the voted codeword in
RAW_DATA and its data bits as read in RAW_CORR, with SINGLE, DOUBLE and
SYNDROME of RAW_STATUS at 0.

A host miss reads the pair that holds its line, with bit 0 of the line
cleared for the first strobe. The following table gives the schedule of a
miss with the bank idle at the nominal code, numbered as in section 4.2, with
R for RD_WAIT of 2 or more.

==========  ======================================================================
Cycle       Action
==========  ======================================================================
0           address phase, CAM lookup
1           first strobe, ``fm_addr`` holds the physical line 2k
R           data of line 2k captured at the end of the cycle, second read issued
R + 1       second strobe, ``fm_addr`` holds the physical line 2k + 1
2R          data of line 2k + 1 captured at the end of the cycle
2R + 1      syndromes S1 and S3 of the pair formed
2R + 2      roots, outcome and correction, registered at the end of the cycle
            together with the error flags of the host port
2R + 3      the requested line written into the return register and the line
            buffer, or the first ERROR cycle
2R + 4      ``hreadyout`` high with OKAY, or the second ERROR cycle
==========  ======================================================================

The pair's two accesses run back to back, so its macro access is 2R cycles
and the miss is 2R + 4 cycles, 26 with the reset value of RD_WAIT. Target 4
holds in BCH mode with the macro access of a pair in place of one access.
With RD_WAIT of 0 or 1 the second strobe comes in cycle 3 and line 2k + 1 is
captured at the end of cycle 3, so a miss takes 7 cycles. The following table
gives the data-phase length in BCH mode.

=========================================================  ============
Case                                                       Cycles
=========================================================  ============
Line-buffer hit, remapped or not                           1
Miss, remapped or not, 0, 1 or 2 bits corrected or         2 x R + 4
uncorrectable, RD_WAIT of 2 or more
Miss, the same cases, RD_WAIT of 0 or 1                    7
=========================================================  ============

The CAM result is always used, so remapped and unremapped reads take exactly
the same number of cycles. A client's pair response is registered behind the
decoder and reaches the client three cycles after the capture of its last
read.

Only the requested line is filled, by the rule of section 4.3, and the other
line of the pair is not. An uncorrectable pair returns the two-cycle ERROR
response for a read of either of its lines, and nothing is filled. An
invalidation of the bank between the first strobe and the fill leaves the line
unfilled, and the data is still returned. A held read is looked up in the CAM
until its first strobe (section 4.4), and its second read goes to the physical
sector of the first.

A miss whose pair decodes with 1 or 2 corrected bits returns OKAY and counts
once in ECC_CORR_COUNT, whichever line held the errors. ECC_CORR_ADDR keeps
the host byte address of the word read and the number of corrected bits. An
uncorrectable pair counts in ECC_UNCORR_COUNT, and ECC_UNCORR_ADDR and
ECC_UNCORR_SYND keep the address and the syndromes S1 and S3. The ECC_CORR and
ECC_UNCORR bits of IRQ_RAW are set as in SECDED mode. A pair with three or more
errors can be miscorrected and returned with OKAY (section 17.2).

When the bank is busy, the first strobe of a host pair comes W1 cycles later
than the schedule gives and the second W1 + W2 cycles later, so the data phase
lasts 2R + 4 + W1 + W2 cycles. W1 follows the rows of section 4.2, except for a
bank busy with another client's pair and for a preempted client, where the
following table replaces them. V is the vote count of the other client's pair,
S the strobe spacing of a pair given above, and E the settle span of section
4.2. A pair is in flight from its first strobe until the capture of its last
read, and a pair issued in the address phase counts as in flight (section
4.2), which adds the one cycle of each row.

=============================================  ===============================
Bank state at the address phase                Extra wait W1, at most
=============================================  ===============================
another client's pair in flight                2VS + 1
reference not nominal, pair in flight          2VS + E + 2
code change pending, pair in flight            2VS + E + 3
client preempted PREEMPT_LIMIT times, whose    2E + 2VS + R + 4
next request is a pair
=============================================  ===============================

With a PREEMPT_LIMIT of 0 every client whose next request is a pair counts
as preempted in the table above, at the nominal code as well, and W1 behind
it is at most 3E + 2VS + R + 4, one settle span more than that row, because
its pair can also take the bank while the code settles back to nominal for
the host pair.

W2 is 0 unless a change of the nominal code (a NOMINAL_REF write or a band
change, section 15.4) comes before the second read of a host pair issues. The
second read issues in the capture cycle of line 2k at the effective nominal
code in force, and only while the change-pending flag is low and the applied
code equals that nominal code. A change whose edge E0 ends that capture cycle
or comes later leaves the second strobe at the old code, as a host read whose
address phase ends on E0 is strobed at the old code. A change whose edge E0
comes earlier makes the second read wait until the sequencer has settled at
the new code, with no other request or pulse resume in between, and W2 is then
at most E + 2. The two lines of a pair can thus be read at different nominal
codes, and the pair is decoded as read.

An erase pulse in progress is suspended once for both reads of a host pair.
The first strobe waits as the erase rows of section 4.2 give, the pulse is not
resumed before the second line is captured, and W2 is 0. No program pulse
starts between the two reads of a pair.

When the nominal code does not settle within SETTLE_TIMEOUT cycles while a
host pair waits for it before its first or its second strobe, the read ends
with the two-cycle ERROR response and the settle error of section 11.2, and
nothing is filled. On a bank with no other client active the data phase of
such a read lasts at most SETTLE_TIMEOUT + 2R + 4 cycles.

These bounds hold with one change of the nominal code in the data phase.
TRIM_DWELL is at least 256 cycles and exceeds E + 2R + 4, which is 154 cycles
with the 200 ns settle of the macro, SETTLE_MIN at most 85 and RD_WAIT at
most 31. No host read in BCH mode therefore meets a second band change of its
bank (section 15.5). With a larger SETTLE_MIN the bound holds while
E + 2R + 4 stays below TRIM_DWELL.

Verification measures the data phase of every host miss in BCH mode against
the latency table above, exactly, for every decode outcome, remapped and not.
The rows for another client's pair, a code change between the two strobes and
a suspended erase pulse are checked as upper bounds on every read that meets
them. The row of a preempted client is checked as an upper bound with a
PREEMPT_LIMIT of 0 only, where it is one settle span tighter than the bound
for that limit. The settle time-out bound is not measured in BCH mode.

17.5 Program and erase
----------------------

In BCH mode the program unit of a main or spare sector is the pair. A program
command names line 2k, the first line of a pair, and carries 256 data bits.
PE_DATA0 to PE_DATA3 hold D[127:0], which is written to line 2k, and
PE_DATA_HI0 to PE_DATA_HI3 hold D[255:128], which is written to line 2k + 1.
The pair is encoded as section 17.1 gives. A command that names an odd line of
a main or spare sector ends at once with status ODD_LINE (section 7.3), with
no read and no pulse, and makes no repair candidate.

A pair program runs in the following steps.

1. Line 2k is read at the blank-check code (section 7.1), and line 2k + 1
   after it when line 2k is blank. A cell of either line that must stay 1 and
   reads 0 ends the command with NOT_BLANK and no pulse, so a refused command
   never leaves a pair half written.
2. Line 2k runs the program loop of section 7.1. Cells that must become 0 and
   read 1 at the program-verify code are pulsed and verified again, up to
   PROG_MAX_PULSES pulses. A line with no cell to program gets no pulse.
3. Line 2k + 1 runs the same loop with its own pulse count, whether line 2k
   verified or reached its limit.
4. The command ends OK when both lines verified, and EXHAUSTED when either line
   reached PROG_MAX_PULSES with cells still failing.

Line 2k + 1 is programmed after an exhausted line 2k because a pair with one
line left erased is far from every codeword, while one or two unverified cells
are corrected on read. PE_STATUS.PULSES gives the pulses of line 2k, and
PE_RESULT gives the pulses of line 2k + 1 and the unverified cells of each
line. An EXHAUSTED command on a logical sector makes a repair candidate of kind
PROGRAM whose line is 2k and whose data is the 256 bits of the pair.

An HV or settle time-out in either line ends the command at once with its
status, and line 2k + 1 is not programmed after a time-out in line 2k. A
program cut by such a time-out or by a reset, between the two lines or within
one, leaves a pair that is undefined until the sector is erased, as a torn
program is in SECDED mode.

Erase commands are the same in both modes, and erase verify reads single raw
lines. Programs of the information sectors are single lines with SECDED in
both modes, whatever line they name.

17.6 Margin scan, relocation and refresh
----------------------------------------

In BCH mode the golden pass of a scan reads the 256 pairs of the sector at the
scan's nominal code through the decoder. The expected value of the cells of
line 2k is D[127:0] and C[8:0] of the corrected pair, and that of line 2k + 1
is D[255:128] and C[17:9], with C in its stored form. F_P and F_E are counted
against these values on the voted reads, as section 8.1 gives. The search
passes read single raw lines and count fail bits over the 137 cells of each
line as in SECDED mode, so targets 1 to 3 hold in BCH mode and are measured in
both modes. An uncorrectable pair in the golden pass ends the scan
UNCORRECTABLE. The information sectors of a BCH bank are scanned by single
lines with SECDED, as in SECDED mode.

The golden RAM holds the corrected data of a pair at one address, line 2k in
its even half and line 2k + 1 in its odd half. A search pass reads both halves
for every line and takes the expected check cells of the line from the encode
of the pair data (section 17.1). These equal C of the corrected pair, because
the decoder returns a codeword. The response stage of the engine passes on
line 2k of a pair in the cycle after the response and line 2k + 1 in the
cycle after that, so the bank must not answer another read of the engine in
the cycle that follows a pair response. Pair reads are issued back to back with up to four in
flight, as single reads are.

A relocation or refresh copy reads the source pair by pair through the decoder
at the nominal code and programs each corrected pair into the same lines of
the destination with a pair program (section 17.5). A pair whose corrected data
is all ones is not programmed, because the erase verify of the destination has
proved it blank. A PATCH command takes the pair that holds its line from the
command data, and the source pair that it replaces never ends the copy
UNCORRECTABLE. The data of a program candidate is a pair. A PATCH start from
REPAIR_CTRL with an odd LINE for a bank in BCH mode is refused.

A refresh read-back reads every destination pair through the decoder and
compares its corrected 256 data bits with those of the source pair read again
in the same way. The destination fails when its pair is uncorrectable or its
data differs.

An uncorrectable source pair, or source pair read again, takes the place of
the double error of SECDED mode in every outcome table. These are the end of a
scan (section 8.4), the results of a relocation (section 9.3), the end of a
patrol scan (section 14.2), the end of a refresh (section 16.4) and the
requests that meet (section 12). REPAIR_STATUS.FAIL_LINE then gives line 2k of
the failing pair.

17.7 Registers
--------------

The mode adds the registers and fields below, at offsets that are free in the
register map, and every other field keeps its place. ECC_CORR, ECC_UNCORR and
the other interrupt bits are unchanged, and ODD_LINE sets PE_ERROR as every
status other than OK does.

The following table lists the new registers.

===========================  ===================  ======  =========  =========================================
Offset                       Name                 Access  Test mode  Description
===========================  ===================  ======  =========  =========================================
0x120 + 0x40 x bank + 4 x n  PE_DATA_HI0..3       RW      no         Program data of line 2k + 1, word n
                                                                     holds D[128+32n+31 : 128+32n]
0x130 + 0x40 x bank          PE_RESULT            RO      no         Per-line result of the last program
0x368 + 0x80 x bank          REC_MODE             RO/RW   write      Mode in use and mode of later records
0x820 + 4 x n                REPAIR_DATA_HI0..3   RW      no         Patch data of line 2k + 1, word n
                                                                     holds D[128+32n+31 : 128+32n]
===========================  ===================  ======  =========  =========================================

PE_DATA_HI and REPAIR_DATA_HI reset to 0. They are used only by programs and
PATCH commands of main or spare sectors in BCH mode and are ignored otherwise.

The following table gives the fields of PE_RESULT, which are cleared at a
start together with PE_STATUS.

=====  =================  ======  =====  ==========================================================
Bits   Field              Access  Reset  Description
=====  =================  ======  =====  ==========================================================
31:24  PULSES_SECOND      RO      0x0    Pulses applied to line 2k + 1 by a pair program, else 0
23:16  UNVERIFIED_SECOND  RO      0x0    Cells of line 2k + 1 still failing program verify at the
                                         end of an EXHAUSTED command, else 0
7:0    UNVERIFIED_FIRST   RO      0x0    Cells of the named line still failing program verify at
                                         the end of an EXHAUSTED command, else 0
=====  =================  ======  =====  ==========================================================

The following table gives the fields of REC_MODE. A write to it is refused
while test mode is off and while the bank is not ready.

=====  =====  ======  =====  ==================================================================
Bits   Field  Access  Reset  Description
=====  =====  ======  =====  ==================================================================
8      USE    RO      input  Mode in use (0 SECDED, 1 BCH), taken by the boot load
0      STORE  RW      0x0    Mode of every later record (0 SECDED, 1 BCH), set to USE when the
                             boot load chooses its record
=====  =====  ======  =====  ==================================================================

The following table gives the new fields of existing registers.

================  =====  =====  ======  =====  =====================================================
Register          Bits   Field  Access  Reset  Description
================  =====  =====  ======  =====  =====================================================
ECC_CORR_ADDR     25:24  BITS   RO      0x0    Bits corrected by the last corrected read, 1 or 2
ECC_UNCORR_SYND   17:9   S3     RO      0x0    S3 of the last uncorrectable pair, 0 after a line
================  =====  =====  ======  =====  =====================================================

In BCH mode ECC_UNCORR_SYND.SYNDROME holds S1 of the last uncorrectable pair.
Both syndromes are taken after the mask is removed (section 17.2). PE_STATUS
gives status 6 ODD_LINE, PE_CAND.LINE and REPAIR_CMD.LINE give line 2k of a
pair, and the data of a program candidate is its 256 bits.
