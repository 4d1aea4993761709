Interface
=========

Dominica-AUD is driven through a descriptor ring and a completion queue in
system memory. Software writes a 64-byte descriptor for each detection job,
advances the ring's tail register and enables the engine. The engine fetches
the descriptor at the ring's head, loads the signature set and the Σ_y
triangle, runs the sweeps, writes the active-user list and one convergence
record per sweep, and finally writes a 16-byte completion entry and raises
the interrupt. Everything runs on one clock, ``clk``, at 360 MHz.

Two tops ship. ``dmn_top_covariance`` fetches a precomputed Σ_y matrix over
AXI4. ``dmn_top_sample`` builds Σ_y from an AXI4-Stream of antenna samples and
has the same registers and memory formats otherwise. The block is built for
LANES = 128 lanes and K_MAX = 2048 signatures, one per user unless a job
groups them (section Users and signatures). A small build (LANES = 16,
K_MAX = 256, define ``DMN_SMALL``) is used for layout and for fast tests.

Ports
-----

=================  =====  ======  ==================================================
port               dir    width   function
=================  =====  ======  ==================================================
clk                in     1       clock, 360 MHz
rst_n              in     1       asynchronous reset, active low
test_mode          in     1       opens every clock gate
irq                out    1       level interrupt, INT_STATUS & INT_ENABLE non-zero
apb_psel           in     1       APB4 slave
apb_penable        in     1
apb_pwrite         in     1
apb_paddr          in     12      byte address, bits 1:0 ignored
apb_pwdata         in     32
apb_pstrb          in     4
apb_pprot          in     3       ignored
apb_prdata         out    32
apb_pready         out    1       low while the block is in reset
apb_pslverr        out    1
axi_aw*            out            AXI4 write address: id (2), addr (32), len (8),
                                  size (3), burst (2), cache (4), prot (3), valid
axi_awready        in     1
axi_w*             out            data (128), strb (16), last, valid
axi_wready         in     1
axi_b*             in             id (2), resp (2), valid; bready out
axi_ar*            out            id (2), addr (32), len (8), size (3), burst (2),
                                  cache (4), prot (3), valid
axi_arready        in     1
axi_r*             in             id (2), data (128), resp (2), last, valid;
                                  rready out
=================  =====  ======  ==================================================

The sample top adds an AXI4-Stream slave:

=================  =====  ======  ==================================================
port               dir    width   function
=================  =====  ======  ==================================================
smp_tvalid         in     1
smp_tready         out    1
smp_tdata          in     32      real part in bits 15:0, imaginary in 31:16
smp_tlast          in     1       on the job's last beat (beat M·L)
=================  =====  ======  ==================================================

AXI4 master
~~~~~~~~~~~

Every burst is INCR with 16-byte beats (AxSIZE = 4), at most 16 beats long,
and never crosses a 4 KB boundary. AxCACHE is 0b0011 and AxPROT is 0b000. The
read IDs name the client: 0 for descriptors and AP tables, 1 for signatures,
2 for Σ_y and 3 for β columns.
Write ID 0 carries results (list entries and convergence records) and ID 1
completion entries. Read data of different IDs may return interleaved in any
order. RREADY and BREADY are high from the second cycle after the block leaves
reset, because a read is issued only when its data has room in the receive
FIFO of its client. Each of these FIFOs holds 32 beats, so a single read
client has at most 32 beats outstanding (two 16-beat bursts), and the four
read clients together at most eight bursts. Up to eight write bursts may be
outstanding, from one write client or both. Every client also queues up to two
cut bursts for the bus. The FIFO size in bursts and the queue depth are
parameters of the master (RX_BURSTS and BURST_QUEUE_DEPTH), 2 in both builds.
With 100 cycles from a read address to its first data beat, one client alone
reads 0.27 beats a cycle, and 0.52 with RX_BURSTS = 4 and
BURST_QUEUE_DEPTH = 3 (``make test``, runs axi_dma and axi_dma_deep).
Write data of a burst may be sent before, with or after its address. A slave
must not depend on that order.

Registers
---------

All registers are 32 bits wide. APB transfers complete with no wait states,
but for one set up during reset (see Reset).
Bytes whose PSTRB bit is low are left unchanged in read-write registers and
clear nothing in write-one-to-clear registers. PSLVERR is returned for an
unmapped address, a write to a read-only register, a partial write to ABORT,
and a write to a configuration register while the engine is enabled or busy;
such writes have no effect. Reads of unmapped addresses, and of bits that no
field defines, return zero.

The ID register reads 0x444D4E12 on both tops.

=======  ================  ======  ===========  =====================================
offset   name              access  reset        fields
=======  ================  ======  ===========  =====================================
0x000    ID                RO      0x444D4E12   7:0 revision (7:4 major, 3:0 minor),
                                                31:8 product code 0x444D4E ("DMN")
0x004    BUILD             RO      build        7:0 LANES, 8 sample variant,
                                                10:9 CONTEXTS, 13:11 NBANKS,
                                                31:16 K_MAX
0x008    CTRL              RW      0            0 ENABLE, 1 STREAM_ENABLE
0x00C    ABORT             WO      0            15:0 ring index, 16 wrap, 31 REQUEST
0x010    STATUS            RO      0x00010000   0 BUSY, 1 HALTED, 7:4 PHASE,
                                                16 RING_EMPTY, 17 CQ_FULL
0x014    ERROR             W1C     0            0 HALT, 1 BUS, 2 PARAM, 3 ABORT,
                                                4 STREAM
0x018    FLAGS             W1C     0            0 REJECTED, 1 SATURATED,
                                                2 LIST_OVERFLOW, 3 EARLY_EXIT
0x01C    INT_STATUS        W1C     0            0 DONE, 1 ERROR
0x020    INT_ENABLE        RW      0            0 DONE, 1 ERROR
0x024    RING_BASE         RW*     0            31:6 base address
0x028    RING_SIZE         RW*     0            15:0 entries
0x02C    RING_HEAD         RO      0            15:0 index, 16 wrap
0x030    RING_TAIL         RW      0            15:0 index, 16 wrap
0x034    CQ_BASE           RW*     0            31:4 base address
0x038    CQ_SIZE           RW*     0            15:0 entries
0x03C    CQ_HEAD           RW      0            15:0 index, 16 wrap
0x040    CQ_TAIL           RO      0            15:0 index, 16 wrap
0x044    SIG_TAG           RO      0            resident signature tag
0x048    SIG_BASE          RO      0            resident signature base
0x04C    SIG_SHAPE         RO      0            15:0 K, 23:16 L, 31 VALID
0x050    JOB_TAG           RO      0            running job's tag
0x054    JOB_INDEX         RO      0            15:0 ring index, 16 wrap
0x058    JOB_SHAPE         RO      0            15:0 K, 23:16 L, 31:24 sweep limit
0x05C    JOB_ANTENNAS      RO      0            15:0 M, 31:16 1/M
0x060    JOB_INV_SIGMA2    RO      0            1/σ²
0x064    JOB_EXIT_LO       RO      0            early-exit threshold, bits 31:0
0x068    JOB_EXIT_HI       RO      0            bits 38:32
0x06C    JOB_DECIDE_LO     RO      0            decision threshold, bits 31:0
0x070    JOB_DECIDE_HI     RO      0            bits 38:32
0x074    JOB_SIGS          RO      0            1:0 log2 S
0x080    LAST_CYCLES       RO      0            cycles of the last completed job
0x084    LAST_UPDATES      RO      0            coordinate updates of that job
0x088    LAST_SWEEPS       RO      0            7:0 sweeps of that job
0x100    CTX0_*            RO      0            context 0 bank (section Two job
                                                contexts)
0x140    CTX1_*            RO      0            context 1 bank
=======  ================  ======  ===========  =====================================

RW* registers are configuration: they can only be written while CTRL.ENABLE
is 0 and STATUS.BUSY is 0. Writing RING_SIZE sets RING_HEAD and RING_TAIL to
zero, and writing CQ_SIZE sets CQ_HEAD and CQ_TAIL to zero. The JOB_*
registers hold the shadow parameters of the job that was fetched last and
passed its checks. LAST_CYCLES counts from three cycles before the
descriptor's ARVALID (on a free read channel) through the cycle after the
completion's write response. STATUS reads 0x00010000 after reset, because
both ring pointers are 0 and RING_EMPTY is therefore 1.

ERROR.BUS, ERROR.PARAM, ERROR.ABORT, ERROR.STREAM and the FLAGS bits are
set with INT_STATUS.DONE after the completion entry of the job that raised
them is written, at the time given under Rings. INT_STATUS.ERROR is set
only by a halt. STATUS.BUSY is zero
while the engine is halted, so the rings can be reconfigured then. ABORT
reads as zero, and a full write to it without REQUEST does nothing. Any
accepted write to RING_SIZE or CQ_SIZE resets the pointers, whatever its
PSTRB. A RING_SIZE of zero stops fetching, and a CQ_SIZE of zero holds the
engine in phase 8. The LAST_* registers change only when an entry is written
successfully, and LAST_UPDATES and LAST_SWEEPS are zero for a failed job.

PHASE reads 0 idle, 1 descriptor fetch, 2 field check, 3 signature and Σ_y
load, 4 sweeps, 5 result writes, 6 draining outstanding transfers,
7 completion write, 8 waiting for completion-queue space, 9 halted. A
context's own status (section Two job contexts) can also read 10, a checked
job waiting for the other context before its signature load, and 11, a
checked job waiting for its banks.

Rings
-----

The descriptor ring and the completion queue each hold SIZE entries (1 to
65,535) at BASE. A ring pointer is an index below SIZE and a wrap bit. It
advances by incrementing the index, and from SIZE − 1 it goes to index 0 and
toggles the wrap bit. A ring is empty when both pointers are equal, and full
when the indices are equal and the wrap bits differ, so every entry can be
used.

Descriptor i is at RING_BASE + 64·i. The engine fetches while CTRL.ENABLE is
1, the engine is not halted and RING_HEAD differs from RING_TAIL, and
advances RING_HEAD when the descriptor's last beat has arrived. Completion
entry i is at CQ_BASE + 16·i. The engine writes an entry only while the queue
is not full (CQ_TAIL differs from CQ_HEAD or the wrap bits agree). It
advances CQ_TAIL four cycles after the entry's write response (the cycle in
which BVALID and BREADY are high). One cycle after that it sets
INT_STATUS.DONE and the entry's ERROR and FLAGS bits, and after a
STREAM_ERROR job it clears STREAM_ENABLE.

Descriptor
----------

Little-endian, 64 bytes, 64-byte aligned.

======  =====  ==================  =================================================
offset  bits   field               legal values (full build; small build)
======  =====  ==================  =================================================
0x00    32     job tag             any
0x04    16     K, signatures       power of two, 256–2048; 64–256
0x06    8      L                   32–128; 8–16
0x07    8      sweep limit         1–255
0x08    16     M                   16–256
0x0A    16     1/M                 U0.16, any (sample variant)
0x0C    32     1/σ²                U3.29, non-zero
0x10    32     signature tag       any
0x14    32     signature base      32-byte aligned
0x18    32     Σ_y base            16-byte aligned
0x1C    32     Σ_y row pitch       bytes, 16-byte multiple, at least 4·L
0x20    32     active-list base    16-byte aligned
0x24    16     list capacity       0–K/S, in users
0x26    8      sample shift        0–7
0x27    8      log2 S              0–3 (S = 1, 2, 4 or 8 signatures per user)
0x28    32     record base         16-byte aligned
0x2C    32     AP word             0 for an ordinary job (section Cell-free jobs)
0x30    64     early-exit thresh.  U17.22 in bits 38:0, bits 63:39 zero
0x38    64     decision thresh.    U17.22 in bits 38:0, bits 63:39 zero
======  =====  ==================  =================================================

A descriptor with any field outside its legal values is not run. Its
completion entry carries the parameter-error status. Both tops check every
field, also those they do not use (Σ_y base and pitch in the sample top, M,
1/M and the sample shift in the covariance top), so that one descriptor is
valid for either top.

A log2 S of zero means one signature per user, so a release 1.1 descriptor
keeps its meaning. Release 1.1 ignored byte 0x27, however, and software
that left it undefined must now write it as zero.

Users and signatures
--------------------

A job can give each user S = 2^J signatures, with J = log2 S from descriptor
byte 0x27. K stays the number of signatures in the set, and the job has
U = K/S users. User u owns signatures u·S to u·S + S − 1 of the set (signature
k is the one at signature base + 32·k), and signature s of user u carries
data value s. An active user sends exactly one of its signatures, so its
choice carries J data bits. At S = 1 every user has one signature and data
value 0, as in release 1.1.

The sweeps run over all K signatures as before, each treated as a user of
its own, and only the list scan at the end of the job groups them.
S is therefore a parameter of the job and not part of the signature set's
identity (tag, base, K and L). Two jobs on one resident set may use
different S without a reload, also while both run at once in the two
contexts. Each context keeps its own job's S, and the scan takes the S of
the job whose list it writes.

The scan reads the γ̂ store in ascending signature order, one word a cycle
as in release 1.1, and keeps four values for the user in hand:

* the largest γ̂ of the user's signatures,
* the index within the user of that signature, replaced only by a strictly
  greater γ̂, so that a tie goes to the lowest index,
* the second largest γ̂, the largest of the user's other signatures (equal
  to the largest on a tie, and zero at S = 1), and
* the number of the user's signatures whose γ̂ is above the decision
  threshold.

After the user's last signature, the user is listed when its largest γ̂ is
above the threshold (strictly greater, the per-signature rule of release
1.1), and the index becomes the entry's data value. Because the scan still
takes one γ̂ a cycle, grouping adds no cycle to a job at any S. A job at
S = 8 takes the same number of cycles as the same job at S = 1 when both
write lists of the same length. A list of other length changes only the
time of its last burst, because a full burst of 16 entries goes out while
the scan runs and a shorter one waits for the scan's end. Every user
starts afresh at its first signature, so a scan that an abort or an error
ends leaves no user state behind for the next scan of either context.

The signatures are not orthogonal, so some of the energy of the signature
a user sent leaks into the estimates of its other signatures. A data value
is therefore uncertain when the entry's count is two or more, or when its
second largest γ̂ is close to its largest, and software should treat it so.
No other user can cause such a count, because every signature belongs to
one user only.

Memory formats
--------------

**Signatures.** Signature k is 32 bytes at signature base + 32·k.
Chip r (0 ≤ r < 128) is the two-bit code in bits 2r+1:2r of that 256-bit
little-endian word, with a = j^code. Chips at or above L are ignored. A load
reads all K signatures, two beats each, in one pass.

**Σ_y.** Element (r, j) of the L×L matrix is the 32-bit word at
Σ_y base + r·pitch + 4·j, with the real part in bits 15:0 and the imaginary
part in bits 31:16, each a 16-bit two's complement number that is saturated
to S15.0 on load. Only the upper triangle (r ≤ j) is read, and the
imaginary part of the diagonal is taken as zero. SATURATED is set only by a
part that is used: an element with r ≤ j < L, and of the diagonal its real
part. Row r is read from
column 4·floor(r/4) up to column L − 1 in whole beats; columns at or above L
in the last beat are ignored. The order of the reads is free.

**Active list.** One 16-byte entry for each user whose largest final γ̂ is
above the decision threshold (section Users and signatures), in ascending
user order, up to the list capacity. Entry i is at active-list base + 16·i,
and its bits are as follows:

=======  ==============================================================
bits     field
=======  ==============================================================
15:0     user index u
23:16    data value, the index within the user of its largest γ̂
31:24    count of the user's signatures above the decision threshold
70:32    largest γ̂ of the user's signatures, U17.22
71       zero
110:72   second largest γ̂ of the user's signatures, U17.22
127:111  zero
=======  ==============================================================

At S = 1 the data value, the count and the second largest γ̂ are all zero,
so an entry equals release 1.1's bit for bit. Note that the count is zero
at S = 1 even though the user's one signature is above the threshold.

For example, take S = 4, a decision threshold of 0.25 (0x100000) and user
37, which owns signatures 148 to 151. Their final γ̂ are:

=========  ==========  =======  ========
signature  data value  γ̂        U17.22
=========  ==========  =======  ========
148        0           0.03125  0x020000
149        1           2.6875   0xAC0000
150        2           0        0x000000
151        3           0.1875   0x0C0000
=========  ==========  =======  ========

Only signature 149 is above the threshold, so the entry holds user 37, data
value 1, count 1, largest γ̂ 0xAC0000 and second largest γ̂ 0x0C0000. Its
16 bytes, from offset 0x00 up, are::

  25 00 01 01 00 00 ac 00 00 00 00 0c 00 00 00 00

Had signature 151 ended at 0.75 (0x300000), the count would be 2, bytes
0x03 and 0x0B would read 02 and 30, and the data value would be an
uncertain one.

**Convergence record.** One 16-byte record for each sweep, written when the
sweep ends, at record base + 16·(sweep − 1): the sweep number (from 1) in
bits 7:0, the number of signatures above the decision threshold at the
sweep's end in bits 31:16, the sweep's largest \|d\| (U17.22) in bits 70:32
and the number of rejected updates of the sweep in bits 111:96; other bits
are zero.

**Completion entry.** 16 bytes:

======  =====  ================================================================
offset  bits   field
======  =====  ================================================================
0x00    32     job tag (zero when the descriptor read failed)
0x04    16     ring index of the descriptor
0x06    8      wrap bit of the descriptor's ring pointer in bit 0
0x07    8      status
0x08    8      flags: 0 REJECTED, 1 SATURATED, 2 LIST_OVERFLOW, 3 EARLY_EXIT
0x09    8      sweeps run
0x0A    16     users above the decision threshold (exact)
0x0C    16     list entries written
0x0E    16     zero
======  =====  ================================================================

The count at 0x0A counts users by the listing rule, those whose largest γ̂
is above the decision threshold, and it is exact also when the list is
truncated. The count at 0x0C is the number of entries written, at most the
list capacity, and LIST_OVERFLOW is set when more users are above the
threshold than the capacity allows. The convergence record keeps counting
signatures, because the sequencer sees one signature at a time. At S > 1
the last record's count can therefore exceed the completion's. In the
example above with signature 151 at 0.75, user 37 adds two to the record's
count and one to the completion's. At S = 1 the two counts agree, and every
output of a job equals release 1.1's.

========  ============  =========================================================
status    name          meaning
========  ============  =========================================================
0         OK            job ran; results are valid
1         PARAM_ERROR   a descriptor field is outside its legal values
2         BUS_ERROR     an AXI error response on one of the job's transfers
3         ABORTED       the job was aborted
4         STREAM_ERROR  sample variant: tlast early or missing
========  ============  =========================================================

Flags, sweeps and counts are zero unless the status is OK.

Errors and abort
----------------

=============================================  ===========================================  ============
event                                          action                                       status
=============================================  ===========================================  ============
descriptor field out of range                  job not run                                  PARAM_ERROR
error response on a read or write of a job     no address after the next cycle;             BUS_ERROR
                                               outstanding transfers drain; a signature
                                               load in progress leaves the set invalid
error response on a completion write           engine halts, ERROR.HALT and INT_STATUS.     none written
                                               ERROR set, CTRL.ENABLE cleared
ABORT write naming the running job             datapath stops at once; outstanding          ABORTED
                                               transfers drain
c ≤ 0 or 1 + d·c ≤ 0                           update rejected                              OK, REJECTED
saturation of Σ_y on load, q, b, h, Σ⁻¹, e,    value saturated                              OK, SATURATED
γ̂ or g
more active users than the list capacity       list truncated, count exact                  OK,
                                                                                            LIST_OVERFLOW
=============================================  ===========================================  ============

One read and one write address may still appear in the cycle after an
error response, because those bursts were taken up in the cycle of the
response. They complete normally, and no address appears later. A failed or
aborted job writes its completion entry only after every transfer it started
has completed. The first cause wins: once a job has a
parameter or bus error, a later abort has no effect, and a bus error after
an accepted abort leaves the job ABORTED. A bus error counts from the
cycle after its error response. An abort and an error in the same
cycle give ABORTED, and a bus error and a stream error in the same cycle give
BUS_ERROR. An abort stops the datapath in the cycle after it acts: a Σ_y
or Σ⁻¹ wordline write issued before then still lands in that cycle, and the
job writes no wordline after it. A descriptor whose fetch fails or is
aborted is still consumed, so RING_HEAD advances past it, and its entry
carries a zero job tag. An abort can overtake the descriptor read before its
address is issued, and the read is then not made. An error response during
the completion write itself halts the engine once the outstanding transfers
have drained. Its list, records and γ̂ are undefined.
Queued descriptors run normally afterwards. After a halt, software clears
ERROR.HALT and sets CTRL.ENABLE again, and the engine continues with the next
descriptor; the entry whose write failed is not retried.

The signature set is marked invalid before the first store write of a load.
Its tag, base, K and L become resident, and the set valid, three cycles after
the last beat of the load arrives with an OKAY response. An abort or a
failure of the loading job that acts within two cycles of that beat still
leaves the set invalid. A job reloads the set when
its tag, base, K or L differ from the resident ones or the set is invalid,
so an abort, an error or a reset during a load always leads to a reload.

Abort
~~~~~

An ABORT write with REQUEST set names a job by its descriptor's ring pointer
(index and wrap bit). It takes effect only if a job is running, its
descriptor pointer matches, and its completion write has not yet been
issued. Otherwise the write has no effect. A job counts as running from
the cycle its descriptor read is requested. The completion write counts as
issued when the job controller hands it to the AXI master, four cycles
before its AWVALID when the write address channel is free. The ABORT write
acts one cycle after its APB access phase. Naming the job removes a race: a
host that decides to abort job A while A finishes and B starts cannot abort
B by mistake.

Two job contexts
----------------

The block runs up to two jobs at once, one in each of its two job contexts,
and interleaves their passes on the one datapath. BUILD.CONTEXTS reads the
number of contexts, 2 in both shipped tops and 1 in a build made with
``DMN_ONE_CONTEXT``. A context holds a job from the cycle the job's
descriptor read is requested until CQ_TAIL advances past its entry, four
cycles after the response to its completion write. A descriptor whose
fetch is decided in between goes to the other context. A job that runs
alone behaves, and takes the same number of cycles, as in a build with one
context, and with one context everything below
reduces to the one-job order of the previous sections.

Fetch
~~~~~

A context is free when it holds no job. The engine starts a descriptor
fetch when CTRL.ENABLE is 1, the engine is not halted, the ring is not
empty, a context is free, no other descriptor is being fetched or checked,
and no checked job waits for its signature set (phase 10, below). The free
context takes the descriptor, and context 0 takes it when both are free.
Descriptors are therefore taken one at a time and in ring order. With two
descriptors queued, the second is fetched as soon as the first job has
passed its check, while the first job is still loading.

Signature set
~~~~~~~~~~~~~

Both contexts share the one signature store, so the two running jobs always
use the same signature set, and with it the same K and L. The set of a job is
its signature tag, base, K and L. When a job passes its check, what happens
next depends on the job in the other context:

* The other context holds no job. The job loads its set as in release 1.0:
  the set is reloaded unless it is resident and valid.
* The other context holds a job with the same set. The job starts at once,
  whether that set is resident or still being loaded by the other job. Its
  Σ_y fill starts, and its sweeps wait until the set is valid.
* The other context holds a job with another set, or a job that failed its
  check. The job waits in its context, in phase 10, until the other job's
  completion has been written, and then loads its set. While it waits, no
  further descriptor is fetched, so no later job can overtake it.

If the load that a job relies on ends without making the set valid (an
abort, a bus error or a stream error of the loading job), the waiting job
loads the set itself. For example, take a ring of jobs A (set S1), B (S2)
and C (S2). A runs in context 0, and B waits in context 1 in phase 10. C is
not fetched. When A's completion has been written, B loads S2, and context 0
then fetches C, which starts at once and sweeps as soon as S2 is valid.

Only one Σ_y fill runs at a time, and fills start in the order the jobs
enter phase 3. A job whose fill cannot start yet, because the other job is
filling, waits in phase 3 until that fill has ended or its job has been
flushed.

Completion order
~~~~~~~~~~~~~~~~

A job ends when its last result write has its response, or, for a failed
job, when its transfers have drained. Completion entries are written one at
a time, in the order the jobs end. When both jobs end in the same cycle, the
older descriptor, the one fetched first, is written first. Entries can
therefore leave the ring order, and software must match them to descriptors
by ring index and wrap bit. When the completion queue is full, only the job
that waits to write its entry is held (phase 8). The other context runs on,
and its job may end and wait in turn.

Abort
~~~~~

ABORT names a job by its ring pointer, as before, and acts on whichever
context holds that job, also on a checked job that waits in phase 10. The
job in the other context is not affected. An abort naming a job that no
context holds, or one whose completion write has been issued, has no
effect.

Errors
~~~~~~

Every transfer is attributed to the context of its job. A parameter error,
a bus error or a stream error fails only the job that raised it: its
transfers drain and its completion is written with the failed status, while
the job in the other context runs on. The failed job's results are
undefined, and the other job's results are those it would have had alone.

An error response on a completion write halts both contexts. The job in the
other context is stopped with it and writes no completion entry, but its
descriptor counts as consumed. The engine halts once the transfers of both
jobs have drained, sets ERROR.HALT and INT_STATUS.ERROR and clears
CTRL.ENABLE. After software has cleared ERROR.HALT and set CTRL.ENABLE
again, the engine fetches from RING_HEAD. A clear of ERROR.HALT acts only
once both contexts have halted, which STATUS.HALTED shows. A clear written
earlier, while the other context still drains the transfers of its job, has
no effect on the halt, and software must clear ERROR.HALT again once
STATUS.HALTED is 1. Software can find a stopped job as
a descriptor before RING_HEAD that has no completion entry. Reset clears
both contexts.

Registers
~~~~~~~~~

STATUS.BUSY is 1 while either context holds a job. STATUS.PHASE shows the
phase of the context that holds the older job, or 0 when neither holds one,
and 9 while the engine is halted. The JOB_* registers show the shadow
parameters of the job that most recently passed its check, in whichever
context. LAST_CYCLES, LAST_UPDATES and LAST_SWEEPS belong to the last
completion entry written, and LAST_CYCLES counts that job's own cycles as in
release 1.0, including any time spent in phase 10.

Each context has a bank of read-only registers, context 0 at 0x100 and
context 1 at 0x140. A build with one context reads zero in the second bank.
The offsets below are within a bank.

======  ==================  =====  ================================================
offset  name                reset  fields
======  ==================  =====  ================================================
0x00    CTX_STATUS          0      0 BUSY (the context holds a job), 7:4 PHASE
0x04    CTX_JOB_INDEX       0      15:0 ring index, 16 wrap of the job it holds
0x08    CTX_JOB_TAG         0      job tag
0x0C    CTX_JOB_SHAPE       0      15:0 K, 23:16 L, 31:24 sweep limit
0x10    CTX_JOB_ANTENNAS    0      15:0 M, 31:16 1/M
0x14    CTX_JOB_INV_SIGMA2  0      1/σ²
0x18    CTX_JOB_EXIT_LO     0      early-exit threshold, bits 31:0
0x1C    CTX_JOB_EXIT_HI     0      bits 38:32
0x20    CTX_JOB_DECIDE_LO   0      decision threshold, bits 31:0
0x24    CTX_JOB_DECIDE_HI   0      bits 38:32
0x28    CTX_JOB_SIGS        0      1:0 log2 S
0x2C    CTX_JOB_APS         0      2:0 B, 9:8 first bank (section Cell-free jobs)
======  ==================  =====  ================================================

CTX_STATUS.PHASE uses the values of STATUS.PHASE and adds 10, a checked job
waiting for the other context before its signature load, and 11, a checked
job waiting for its banks (section Cell-free jobs). A context that
waits while the other context writes its completion entry reads 7. The
halted phase 9 shows in both banks. CTX_JOB_INDEX is set when the context
starts its descriptor fetch. The CTX_JOB_* parameter registers are set when
the job passes its check (for a cell-free job, the check of its AP table,
section Cell-free jobs), so for a job that failed its check or its fetch
they still hold the previous job of that context. All of them keep their
values after the job has ended, and the unused offsets of a bank read zero.

Cell-free jobs
--------------

A cell-free job detects one population of K signatures from the covariances
of B access points (APs) at once, 1 ≤ B ≤ NBANKS. Each AP has its own
antenna count M_b, noise level σ_b² and Σ_y, and the host supplies for each
user its large-scale fading β to each AP. The engine keeps the state of each
AP in a bank: the Σ⁻¹ and Σ_y triangles, the β column and the pending rank-1
update. Both shipped tops have NBANKS = 4, and a build with one context has
one bank. An ordinary job uses one bank, so it is a cell-free job of one AP
whose weight and β are all 1.0, and it gives exactly that job's outputs.

The host scales each user's β so that its strongest AP has β = 1.0. The
decision threshold then keeps its meaning, because γ̂ estimates the user's
power at its strongest AP. A β of zero leaves the AP out of the user's
cluster. The AP weight ω_b = M_b / max M makes an AP with more antennas
count for more.

AP word and tables
~~~~~~~~~~~~~~~~~~

The descriptor's AP word at 0x2C holds B in bits 4:0 and the address of the
AP table in bits 31:5, so the table is 32-byte aligned. An AP word of zero
is an ordinary job. For a cell-free job the descriptor's M, 1/M, 1/σ²,
Σ_y base, Σ_y pitch and sample shift are neither used nor checked, because
each AP record gives its own. JOB_ANTENNAS and CTX_JOB_ANTENNAS then show
bits 8:0 of the descriptor's M and its 1/M, which the job does not use.

The AP table is a 32-byte header followed by B records of 32 bytes, record i
at table + 0x20 + 0x20·i. Reserved bytes are ignored.

======  =====  ===================  ============================================
offset  bits   field                legal values
======  =====  ===================  ============================================
0x00    32     β table base         16-byte aligned
0x04    224    reserved
======  =====  ===================  ============================================

Each AP record:

======  =====  ===================  ============================================
offset  bits   field                legal values (as the descriptor's field)
======  =====  ===================  ============================================
0x00    16     M_b                  16–256
0x02    16     1/M_b                U0.16, any (sample variant)
0x04    32     1/σ_b²               U3.29, non-zero
0x08    16     weight ω_b           U1.15, 1–0x8000 (0x8000 is 1.0)
0x0A    8      sample shift         0–7
0x0B    40     reserved
0x10    32     Σ_y base             16-byte aligned
0x14    32     Σ_y row pitch        bytes, 16-byte multiple, at least 4·L
0x18    64     reserved
======  =====  ===================  ============================================

The β table holds one column of U = K/S entries per AP, column i at
β table base + 2·U·i. Entry u of a column is the 16-bit U1.15 β of user u,
little-endian, so all S signatures of a user share it. An entry above
0x8000 is read as 0x8000 (1.0).

For example, a job with K = 64, S = 1 and B = 2 whose AP table is at
0x0004_0000 and whose β table is at 0x0005_0000 has the AP word 0x0004_0002.
The table's header holds 0x0005_0000 at 0x0004_0000, the two records sit at
0x0004_0020 and 0x0004_0040, and the β columns at 0x0005_0000 and
0x0005_0080. A user heard best by AP 1 and at a quarter of that power by AP
0 has the β entries 0x2000 in column 0 and 0x8000 in column 1.

Checks and errors
~~~~~~~~~~~~~~~~~

The following are parameter errors, and the job is not run:

* B > NBANKS, or B = 0 with a non-zero table address,
* a β table base that is not 16-byte aligned, and
* an AP record field outside its legal values.

The descriptor's own checks come first. The AP table is read through the
descriptor's read ID after those checks pass, and its fields are checked when
it has arrived, so a job that fails there has already passed its descriptor
checks. This matters only in the sample top (below). An error response on
the AP table, on a β column or on any AP's Σ_y read fails the job with
BUS_ERROR like any other read of the job.

Banks
~~~~~

A job holds B banks, an ordinary job one. Context 0 takes banks 0, 1, ...
in AP order and context 1 takes banks NBANKS − 1, NBANKS − 2, ..., so two
ordinary jobs never share a bank. A checked job whose banks are still held
by the other context's job waits in its context with CTX_STATUS.PHASE 11,
and no further descriptor is fetched meanwhile, as for a job waiting for its
signature set (phase 10). The job it waits for always ends, and the ring
order holds. A job's banks are released when it ends, whatever its status.

CTX_JOB_APS (offset 0x2C of a context bank) shows the held job's B in bits
2:0 (zero for an ordinary job) and its first bank in bits 9:8. For a
cell-free job the JOB_* and CTX_JOB_* registers, CTX_JOB_APS included, are
set when its AP table has passed its checks, so a job that fails on its AP
table leaves them unchanged.

Updates
~~~~~~~

The cluster of a user is the set of APs whose β entry is non-zero. Every
update of a user runs over its cluster's banks, and banks outside it are
neither read nor written. The step that combines the APs is defined in the
datapath chapter, section Cell-free combining, and equals the single-AP
update when the cluster has one AP with ω = β = 1.0. If any AP of the
cluster gives c ≤ 0 or 1 + dβc ≤ 0, or the combined H rounds to zero, the
whole update is rejected and FLAGS.REJECTED is set.

A user whose cluster is empty gets no update. In sweep 1 its γ̂ is written as
zero, and later sweeps skip it, so it is never listed, whatever an earlier
job left in the γ̂ store. It still counts as one step of each sweep, so
LAST_UPDATES counts K updates a sweep as for an ordinary job.

Frames in the sample top
~~~~~~~~~~~~~~~~~~~~~~~~

A cell-free sample job takes B frames in AP order. Frame i has M_i·L beats
with its own tlast on its last beat, and uses AP i's sample shift and 1/M_i.
A job that passes its descriptor checks pushes one owner entry for each of
its B frames. A job that then fails (on its AP table, a bus error, an abort
or a stream error) owes exactly the frames it has not finished, and the
rest of a frame in progress is dropped. A job that fails its descriptor
checks owes max(B, 1) frames, with B read from bits 4:0 of its AP word, also
when B exceeds NBANKS. A job whose descriptor read fails or is aborted owes
one frame. An entry is delivered only to a job that holds its
banks, and smp_tready stays low until then.

Concurrent requests
-------------------

Where requests can meet on one address or resource, the outcome is as
follows.

* A RING_TAIL write during a descriptor fetch does not affect that fetch. It
  is taken into account when the next fetch is decided.
* An abort that is accepted in the same cycle as the completion write is
  issued has no effect. The job completes with its own status.
* A CQ_HEAD write while the engine waits for space takes effect at once; the
  completion write is issued in a later cycle.
* Writes to the configuration registers while enabled or busy are refused
  with PSLVERR. The JOB_* registers are read-only; the running job's shadow
  parameters cannot be changed.
* A ring pointer wraps as described under Rings. Software must not advance
  RING_TAIL past a full ring; the engine does not check it.
* The order of read data between IDs, and of write data against its address,
  is free.

Sample stream
-------------

This section applies to ``dmn_top_sample``. In the covariance top,
CTRL.STREAM_ENABLE reads as zero and has no effect.

Each descriptor that the engine consumes is matched with one frame of the
stream, in ring order, whatever becomes of the job. A frame is M·L beats,
antenna by antenna. Beats are counted from 1: beat m·L + r + 1 carries
sample r of antenna m (both counted from 0), and tlast comes with the last
beat, beat M·L. At M = 16 and L = 8, for example, tlast is on beat 128. Each 16-bit part x becomes the S9.0 sample
sat_9(rnd(x, shift)) with the descriptor's sample shift, as the datapath
chapter defines in section Sample variant. A part that saturates sets
SATURATED.

Each beat taken at the port (smp_tvalid and smp_tready high) first lands in
a port register of two entries, and the front end acts on it from the next
cycle on. The front end therefore runs one cycle behind the port. In the
rest of this section a beat is taken or dropped when the front end takes it
from the port register, and a beat that waits there belongs to the same
frame as the beats before it.

The front end keeps a queue of frame owners in job order. When the job
controller has checked a sample job, it pushes one entry for it: the job's
context if the job runs, or a drop if it failed its check or its descriptor
fetch. Each entry takes the next frame. A context's entry delivers the frame
to that context, and a drop accepts the frame's beats and discards them up to
and including its tlast. Consecutive drops share one entry with a count,
which holds at 65,535 rather than wrap, so the queue never needs more than
five entries with two contexts. No completion waits for the stream.

A job that ends before its tlast was taken turns its own entry into a drop,
or the rest of its frame if the frame has begun, and leaves the entries of
the other context alone. This covers a bus error in any phase, an abort
before the frame's tlast and a missing tlast. A failed or aborted job stops
taking beats when the job controller flushes it (STATUS.PHASE becomes 6), so
its frame is dropped exactly when its tlast was not taken before that cycle.
A beat taken in the cycle of the flush is discarded, and from the next cycle
on the job's entry is a drop. The rest of its frame is therefore dropped at
one beat a clock while the job's transfers drain, and the next frame can
follow before the failed job's completion has been written. A job that has
taken its tlast owes nothing, whatever its status. A job that a halt
stops (the other context's completion write failed) is treated the same
way: it writes no completion entry, and its entry, or the rest of its
frame, becomes a drop in the cycle the halt stops it. The drop is kept
through the halt, so after software has cleared it the next job's frame is
still the next one it gets. For example, with job
A in context 0 waiting for its frame, job B failing its check and job C in
context 1, the queue holds A, a drop and C: frame 1 goes to A, frame 2 is
dropped and frame 3 goes to C, even if A is aborted meanwhile (then frames 1
and 2 form a run of two drops).

With one context the queue reduces to the owed-frame count of release 1.0.
There a failed job's entry becomes a drop only when its completion is
issued, in the second cycle after it, so the rest of its frame waits with
smp_tready low from the flush until then. A job that never started its fill
adds a drop at the same point, and if that happens in the cycle in which a
dropped tlast is taken, the two cancel and the count stays as it was.

A tlast before beat M·L ends the job with STREAM_ERROR, and because the frame
has ended, nothing is owed. A beat M·L without tlast also ends the job with
STREAM_ERROR, and the rest of that frame is dropped. ERROR.STREAM is set
with the completion entry of such a job. Either error ends only the job
whose frame it was.

The front end wants beats in exactly these cases:

* CTRL.STREAM_ENABLE is 0. Every beat is accepted at the port and dropped
  there, the port register is emptied and the drop counts are held at zero.
  Dropping keeps no state, so it needs no clock.
* STREAM_ENABLE is 1 and the entry at the head is a drop. Beats are dropped
  through the next tlast.
* STREAM_ENABLE is 1, the head entry is a context that is filling, from its
  fill start to its last beat (beat M·L, or an early tlast), and the
  covariance builder has room for the frame. Beats are taken at one per
  clock, with no bubble from the design at any L while the source has no
  gap of 16 cycles or more.

smp_tready is a register output and follows this wish one cycle late. It is
high in a cycle exactly when, in the cycle before, STREAM_ENABLE was 0, or
the front end wanted beats, the port register either held no beat or gave
its first beat to the front end, and no tlast was taken at the port or
waited in the port register. The second entry of the port register holds
the beat that the late smp_tready can still let in, so one beat a clock is
kept. After a tlast the port takes no beat until the front end has taken
that tlast, so smp_tready is low for at least the two cycles after every
tlast and the port register never holds beats of two frames. smp_tready is
low while the block is in reset and in the first cycle after it. The fill
starts as the job enters phase 3, so with one context smp_tready rises in
the third cycle of phase 3 and falls in the cycle after the last beat is
taken at the port.

The front end wants no beat while the queue is empty (a job that has no
context yet takes no beat, and the source holds the next frame until its job
starts to fill), and while the head context has not yet started its fill.
The builder works on one frame at a time, so it has room for the frame of
one context only once the last build pass of the other context's frame has
been written, about W + 10 cycles after that frame's last beat. With two contexts, the builder also has no room for a short
time after a silent source returns, as described below. A dropped frame is
dropped as soon as its beats arrive, once the two cycles after the tlast
before it have passed. smp_tready shows the disabled stream in the cycle in
which STREAM_ENABLE is set, so a beat offered in that cycle is taken into the
port register and waits there for the entry of the next frame. Software
stops the source at a frame boundary before it sets STREAM_ENABLE, so this
beat can only be the first of the next frame. The port register runs on
``clk``, and smp_tready needs no gated clock, so the front end's clock stays
gated while the beats of a dropped frame pass, and only its tlast opens it
(section Power).

Once a frame has begun, the front end stops wanting beats only in these
cycles, and smp_tready is low in the cycle after each of them:

* With two contexts, after a window release, until the pass in flight ends
  (described below).
* With two contexts, in the two cycles after a beat M·L without tlast. The
  job's flush then makes the rest of the frame a drop.
* With one context, from the cycle after the flush of a failed job, or after
  a beat M·L without tlast, until the drop takes effect in the second cycle
  after the job's completion is issued.

For example, with two contexts, a job whose signature read fails halfway
through its frame keeps smp_tready high through its flush, and from the next
cycle the rest of its frame is dropped at one beat a clock while its
transfers drain. Neither the flush nor the end of the job in the other
context lowers smp_tready inside a frame.

While a frame flows to one context, the other context's passes share the
datapath with the frame's build passes, which are never delayed. The
builder therefore gives the pass arbiter a window, the cycles left before
the build of the current antenna could start if the source sent one beat a
clock, and the arbiter grants a pass of the other context only if it ends
inside that window (datapath chapter, section Pass schedule). Once the
first build pass of a frame has issued, a frame that streams at one beat a
clock leaves no window long enough for a fused or Σ_y pass in either build,
so the sweeping job pauses while the frame streams. This is the price of
taking one beat a clock.

A source that stops sending must not stop the other job as well, since the
source may be waiting for that job to complete. The builder releases the
window when all of the following hold:

* the head context's frame is open, before its first beat or between two
  beats,
* smp_tvalid has been low for 16 consecutive cycles and is still low, and
  no beat waits in the port register,
* no build or scale pass is owed, that is, the last beat taken did not end
  an antenna whose build has yet to issue, and
* a pass of the other context is waiting that does not fit the window.

The builder sees smp_tvalid through the port register, one cycle late, so
the window is released one cycle after these conditions first hold at the
port. While the window is released, smp_tready is low and the arbiter grants
passes as if no frame flowed, so the other job keeps sweeping for as long as
the source stays silent. The release ends two cycles after smp_tvalid
rises. The front end's wish already counts the release as ended in the
cycle before, so smp_tready can rise in the cycle in which the release ends.
It is low in the two cycles in which the beat is first offered, and stays
low until the pass in flight ends before the build of the current antenna
could start. A beat offered after a release therefore waits for at most
max(2, W + 2 + r − L) cycles, where r is the number of beats of the antenna
already taken and W = min(L, LANES/2). That is two cycles at the start of an
antenna and at most W + 1 cycles anywhere (65 on the full build and 9 on the
small build). From then on beats are taken at one a clock again. For
example, at L = 32 on the full build, a source that pauses after beat 12 of
an antenna may find smp_tready low for up to 14 cycles when it resumes.

A gap shorter than 16 cycles never releases the window, so a source with
short gaps, such as a FIFO that runs dry for a few cycles, keeps its full
rate. A silent source delays the other job by at most 17 cycles before the
release. A job that runs alone, and a build with one context, never release
the window, because no other pass waits. The y buffers are not affected,
because the build of an antenna still starts in the cycle after its last
sample lands and a low smp_tready can only delay beats, which widens the
slack described below.

After reset, STREAM_ENABLE is 0, so every beat is accepted and dropped from
the second cycle after the block leaves reset, the first in which smp_tready
is high. Software stops the source at a frame boundary and then sets
STREAM_ENABLE. From then on frames go to the jobs in order. This realigns the stream with the descriptors after a reset in
mid-frame, when the source may still hold the rest of an old frame. Software
sets STREAM_ENABLE only while no sample job is queued or running. A job
that starts to fill while STREAM_ENABLE is 0 ends at once with STREAM_ERROR
and owes nothing. A job that is taking its frame when STREAM_ENABLE is
cleared ends with STREAM_ERROR.

A frame of the wrong length puts every later frame out of step with the
descriptors, and the front end cannot tell which beat starts the next
frame. The completion of a STREAM_ERROR job therefore clears
STREAM_ENABLE (also against a CTRL write in the same cycle, and at the time
given under Rings), and later
sample jobs end with STREAM_ERROR until software has stopped the source at a
frame boundary and set STREAM_ENABLE again. No job can then complete with
OK on another job's frame.

The build pass of one antenna writes each Σ⁻¹ wordline a few cycles (fewer
than eight) after it reads it, and the pass of the next antenna cannot start
until that antenna's last sample has arrived, at least L ≥ 8 beats later.
No wordline is read while a write to it is pending, so the front end neither
forwards nor stalls, also at L = 8 on the small build. A checker asserts
this.

The scaled samples go to two y buffers of LANES samples, antenna m to buffer
m mod 2, so the build pass of antenna m reads its buffer while antenna m + 1
arrives in the other. A sample is written into its buffer in the cycle after
the front end takes its beat, and the build pass of an antenna starts in the
next cycle, two cycles after the front end took the antenna's last beat and
at least three cycles after the port took it. At one beat per clock,
sample r of a buffer is therefore overwritten exactly L + r cycles after the
first token of the pass that reads it, and never earlier with gaps in the
stream. The engine takes a pass's samples within that time. The next
frame, of either context, starts again in buffer 0, and only after the
engine has written the last build pass of the frame before, so no buffer is
overwritten while a pass still reads it. A checker asserts the bound.

Input level
-----------

The datapath's fraction bits were sized for inputs near one level, so the
detection figures hold only within a range around it. The level is the RMS
of one part of the S9.0 samples from which Σ_y is formed: the samples after
the shift in the sample variant, and in the covariance variant the samples
from which software formed Σ_y. The design point is 16 LSB. The equal-error
target (at most 1.10 times the double-precision model) is met from
8 to 64 LSB, the range that the word-length study measured with the
present formats (section Input level, ``make wordlength-input``).

Σ_y(r, r) is the mean power of row r over the antennas, both parts
together, so the mean of the Σ_y diagonal is twice the square of the level:

======  ========================
level   mean of the Σ_y diagonal
======  ========================
8       128
16      512
32      2,048
64      8,192
======  ========================

Aim at 16 LSB rather than the top of the range. At 64 LSB the samples clip
at their S9.0 limit, only four times the RMS, in most jobs. The detection
figures still hold there, but in the sample variant nearly every job then
raises SATURATED.

In the covariance variant, software scales Σ_y so that the mean of its
diagonal lies between 128 and 8,192, close to 512, and gives 1/σ² for the
noise power at the same scale.

In the sample variant, the sample shift s divides the 16-bit stream parts by
2^s with rounding. Software picks s from the RMS R of the stream parts,
which the radio's gain control sets or software measures on earlier
occasions:

  s = round(log2(R/16)), limited to 0 … 7.

For R from 11.3 to 2,896 LSB the level R/2^s then lies within a factor √2
of 16 LSB (11.3 to 22.6 LSB), inside the range. For example, a stream with
R = 300 gives log2(300/16) = 4.23, so s = 4 and a level of
300/16 = 18.8 LSB. The noise power in the descriptor's 1/σ² is that of the
shifted samples, the stream's noise power divided by 4^s. A stream weaker
than 8 LSB cannot be raised by the shift and must be amplified before the
block, and one stronger than 2^7 times the upper end (8,192 LSB) stays above
the range.

Reset
-----

``rst_n`` resets the whole block, which has one clock domain. Its assertion
is asynchronous, and its release is synchronized to ``clk`` inside the block,
so the block leaves reset two cycles after ``rst_n`` rises. While in reset,
APB PREADY is low and every AXI VALID and READY output is low. Transfers in
flight on AXI when reset asserts are abandoned. Every register returns to its
reset value, the signature set becomes invalid and both rings return to
index 0. An APB access whose setup phase falls in the first cycle after the
block leaves reset completes normally. One set up while the block is still in
reset waits with PREADY low and completes in the second cycle after the
block leaves reset, which is the only case of APB wait states. An access in
progress when reset asserts is treated as one set up during reset. It
completes, and a write acts, in the second cycle after the block leaves
reset.

Power
-----

Each unit outside the register file runs on its own gated clock, which the
power controller derives from ``clk``. The register file and the power
controller stay on ``clk``. A gate latches its enable while the clock is low,
so an enable that is high in a cycle clocks the edge that ends that cycle,
exactly like a flop enable. A unit's enable is high while the unit is busy or
has something pending, and in every cycle in which an event aimed at it is
presented. An event is therefore taken at the same edge as in an ungated
design, and waking up costs no cycle.

===================  ======================================  ==========================================
unit                 clock runs while                        also in the cycle of
===================  ======================================  ==========================================
job controller       a job runs (STATUS.BUSY), a descriptor  any APB write, ring or queue reset, abort,
                     is queued with CTRL.ENABLE set and the  halt clear; any of its one-cycle outputs
                     engine not halted                       (unit starts, flush, events)
DMA                  a transfer is outstanding or read       a client request, RVALID or BVALID, flush,
                     data waits for a client                 error clear
signature store      a load is in progress                   load start, flush, an engine read
Σ_y loader           a fill is in progress                   load start, flush, read data, the end of a
                                                             job
stream front end     a fill is in progress, or a sample or   load start, flush, the end of a job, the
                     a stream error is handed on             tlast of an owed frame, STREAM_ENABLE
                                                             clear while a frame is owed
covariance builder   a fill, a build pass or the scale pass  load start, flush, the engine's last write
                     is in progress                          of a pass, a saturated Σ_y write
engine               the sequencer is busy, or a token or    engine start, flush, a Σ_y write, a source
                     result is in the datapath               token, a flag clear
result writer        a scan, list, record or write is in     results start, flush, a γ̂ read or write,
                     progress                                a convergence record
===================  ======================================  ==========================================

The covariance top has one gate for its Σ_y source, the loader, and the
sample top has two. The stream front end's gate clocks its frame position
and owed count, while its job shape and beat data sit on the builder's gate,
which is open for the whole fill. The port register of the stream has no
gate. It runs on ``clk``, and its flops load only when a beat is taken with
STREAM_ENABLE at 1, so it changes nothing while no beat arrives, and with
STREAM_ENABLE at 0 the beats are dropped at the port without loading it.
While a frame is owed and no job fills, both gates are closed. The owed
frame's beats pass the port register and are dropped on the held count, and
only its tlast opens the front end's gate, for the one cycle in which the
front end takes it from the port register and counts it off.

The engine has no drain count. Its in-flight indication is the OR of one
register in each of its pipelined units: the token delay line, the read
stages of the two triangles, the row broadcast, the MAC array, the adder
tree and the scalar element. Each register is loaded with the OR of the
valid flags that the coming edge will set in its unit, the token entering in
that cycle included, so it is high in every cycle in which the unit holds a
token or a result not yet taken. The lanes all shift the same operand-stage
valid, so the array registers one copy of that chain. The engine's gate
therefore closes in the cycle after a source token leaves the last stage of
the delay line, 14 cycles after the token on the full build and 13 on the
small one. After a flush the delay lines keep their registers high for one
more cycle, and the array keeps its own until the lanes have drained.

A register write is presented in the cycle after its APB access phase, as the
job controller sees it. The job controller's clock also runs while a job
waits for completion-queue space, because LAST_CYCLES counts those cycles.
In the first cycle after reset every gate is open, so that RREADY and BREADY
come up as specified. ``test_mode`` opens every gate.

===========================================  ============
wake-up and close                            cycles
===========================================  ============
event presented to first edge of its unit    0 (same edge)
last activity to gate closed                 1
last source token to engine gate closed      14 (13 on the small build)
===========================================  ============

The block is idle when no descriptor is queued (or CTRL.ENABLE is 0, or the
engine is halted), no job runs, no transfer is outstanding and the stream
front end owes no frame. An idle block has every gate closed at most 14
cycles after its last activity, and from then on no flop outside the
register file changes until the next register write.

Each RAM macro is quiet while every unit that drives its pins has its clock
stopped. A quiet macro has its enables held low by its wrapper. Its address
and data pins hold the values of the last access, because the units that
drive them are stopped. A macro leaves quiet mode in the cycle of its first
access.

==============  ===========================  =====================================
RAM             pins driven by               quiet while
==============  ===========================  =====================================
signatures      signature store, engine      the signature store's clock is stopped
γ̂ store         result writer, engine        the result writer's clock is stopped
Σ⁻¹ triangle    engine                       the engine's clock is stopped
Σ_y triangle    engine, Σ_y source           the engine's and the source's clocks
                                             are stopped
==============  ===========================  =====================================

The engine reads the signatures and the γ̂ store only through events that
open the owner's gate, so a read never meets a quiet macro. ``test_mode``
takes every macro out of quiet mode.
