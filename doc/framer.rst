Framer
======

``btm_framer`` collects the C channel samples of each output instant into one record, stores the
record in an SRAM FIFO and sends it whole on the AXI4-Stream master. The record format is the one in
the interface document (Output records), with R = HeaderBeats + ceil(C / 8) + ceil(C / 2) beats of 64
bits. The FIFO holds RecordsInFifo = 32 records, which is 8 ms at 0.25 ms intervals.

Space for a whole record is reserved when its first sample arrives, and the record becomes visible to
the stream side (published) only when all of its beats are written. A record that does not fit at its
first sample is dropped whole. Its samples are still accepted and discarded, ``gap_o`` strobes, and the
gap count of the next record written tells the host how many records were lost. Nothing else ever
drops a sample.

Ports and parameters
--------------------

===========  =======  ========  ==========================================
Parameter    Default  Range     Meaning
===========  =======  ========  ==========================================
NumChannels  128      1 to 128  channels C
===========  =======  ========  ==========================================

============  ===  ====================  ===================================================================
Port          Dir  Type                  Use
============  ===  ====================  ===================================================================
clk           in   logic                 clock
rst_ni        in   logic                 synchronized reset, active low
cfg_i         in   ``cfg_t``             only ``run`` is used
cfg_gen_i[2]  in   ``cfg_t``             ``rate`` per generation, for the header
grid_span_i   in   9 bits [2]            records of each generation that settle at least
in_valid_i    in   logic                 input sample valid
in_i          in   ``channel_sample_t``  one sample per channel per output instant, channel order
in_ready_o    out  logic                 input sample accepted
tdata_o       out  64 bits               AXI4-Stream data
tkeep_o       out  8 bits                AXI4-Stream byte qualifiers
tlast_o       out  logic                 last beat of a record
tvalid_o      out  logic                 AXI4-Stream valid
tready_i      in   logic                 AXI4-Stream ready
gap_o         out  logic                 strobe per record dropped
record_o      out  logic                 strobe per record published in the FIFO
generation_o  out  logic                 generation of the last record started, dropped ones included
free_records  out  6 bits                ``free_records_o``, record slots free now, registered
overrun_o     out  logic                 design-error strobe, never raised
============  ===  ====================  ===================================================================

The framer counts channels itself. Sample n after a record start belongs to channel n, and a record
starts with the first sample accepted after reset, after ``cfg_i.run`` rises, or after the last
channel of the previous record. ``in_i.channel`` is not used by the logic (the checker asserts that it
matches).

Record assembly
---------------

A record is written as its samples arrive. The status byte of channel c is
``{1'b0, in_i.pair, in_i.flags}``, which gives the bit order of the interface document (CLIP in bit 0,
SOURCE in bits 5:4, SETTLING in bit 6). A sample beat is written after every odd channel and after the
last channel, a status beat after every eighth channel and after the last channel, and beats 0 and 1
after the last channel. The upper half of the last sample beat and the status bytes beyond channel
C - 1 are zero. Every beat is written once, whole.

Beat 0 carries the record flags and the gap count. GAP, EPOCH, LOCKED, HOLDOVER, SLEWING and STEP are
fixed at the first sample. INVALID is the OR of the INVALID status flags of all C samples, and SETTLING
is decided with it at the last sample.

============  =========================================================================================
Record flag   Source
============  =========================================================================================
GAP           the gap count is not zero
SETTLING      the record belongs to the settling span of its generation (below)
EPOCH         ``tag.epoch`` of channel 0
LOCKED        ``tag.locked`` of channel 0
HOLDOVER      ``tag.holdover`` of channel 0
SLEWING       ``tag.slewing`` of channel 0
STEP          ``tag.step`` of channel 0
INVALID       OR of ``flags.invalid`` over the channels
============  =========================================================================================

Time tags
---------

Every channel sample of one record carries the same tag, the tag of the record's last tick, which the
resampler takes from the grid token and the later stages pass on (the checker asserts that channels 1
to C - 1 carry the tag of channel 0). The framer copies ``tag.label`` and ``tag.index`` (the record's
index within its pulse interval) of channel 0 into beat 1 and takes the flags above from it. It does
not count records itself, so a dropped record leaves a gap in the indices of the records written and
the GAP flag of the next one tells how many are missing.

Settling
--------

A generation starts settling with its first record, which is the first record after reset, the first
after ``cfg_i.run`` rises, or a record whose generation differs from that of the previous record
started. Settling ends at the first record of the generation that is at least ``grid_span_i[g]``
records after its first record and whose INVALID flag is clear. That record and every later record of
the generation have SETTLING clear, and every record before it has SETTLING set, whatever the flags of the
records after it. Dropped records take part in this rule like records that are written, both in the count
and as the first valid record, so when that record is dropped the next record written already has
SETTLING clear. A record abandoned by a stop decides nothing, because the next record after a start
opens a new span.

The count covers the refill of H6 and the final filter, whose windows start a generation empty. The top
level drives ``grid_span_i[g]`` with L / 2 + 7 for the bank length L of generation g (grid.rst,
Records and settling). The INVALID flag covers the rest: the resampler marks its outputs invalid while
their windows reach before the first complete input of the generation (``PreSpan``), and the later
stages pass the flag on. Settling needs a down counter of the span (``span_q``) and one bit per record
(``settle_q``).

Gap counting
------------

The gap count is a 16-bit counter that saturates at 65535. It counts every dropped record and is copied
into beat 0 of the next record written, which also gets the GAP flag. The count restarts at zero when
that record's last sample is accepted. A record abandoned by a stop does not take the count, so the next
record written still reports it. Reset clears the count.

Record FIFO
-----------

The FIFO is a ring of 32 x R beats in two single-port RAMs (``btm_ram_sp``) of 16 x R words each.
Beat address a is word a / 2 of bank a mod 2, so consecutive beats alternate between the banks. Records
occupy fixed slots, because every record has R beats and the ring holds exactly 32 of them.

Two counts describe the ring. ``reserved`` holds the beats of every reserved record not yet read from
the RAM, and ``published`` the beats of published records not yet read.

* A record fits when ``reserved`` <= 31 x R at its first sample. It then reserves R beats at the next
  slot.
* Its beats are written while it arrives. The record is published when its last sample has been taken
  and every one of its beats is in the RAM, which adds R to ``published`` and advances the slot, and
  ``record_o`` strobes one cycle later.
* The read side reads one beat per cycle while ``published`` is not zero, and each read takes one beat
  from both counts.

``free_records_o`` is the number of records that would fit now: RecordsInFifo minus the records that
hold a slot, which are the reserved record being written and every published record whose last beat
has not yet been read into the output buffer. It is a register that decrements at a reservation and
increments when a stop releases a reservation or the last beat of a record is read, so it changes at
most by one per cycle and follows those events by one cycle. A record fits at its first sample exactly
when ``free_records_o`` is not zero. The resampler holds a catch-up tick while it is below 4, until the
stream's 64th input of the generation (see the grid document).

Reads have priority over writes. The pending beat writes (one sample beat, one status beat, beats 0
and 1) wait in registers, and in every cycle the first of them, in that order, whose bank is not being
read is written. Because the read address alternates between the banks, a pending write waits at most
one cycle for the read. Each sample waits only for the pending write it needs, and the first sample of
a record waits until the previous record is published, so ``in_ready_o`` is never low for more than 12
cycles in a row while the framer runs.

The read data of the RAM arrives two cycles after the address and is registered into an output buffer
of four beats. A read is issued only when the buffer has room for it and for the reads in flight, so
the stream side reads at most four beats ahead of the AXI handshake. Space for a new record is judged
against ``reserved``, so a record fits as soon as the beats of the oldest record have been read into the
buffer.

Output stream
-------------

``tvalid_o`` is high while the output buffer holds a beat, and ``tdata_o``, ``tkeep_o`` and ``tlast_o``
come from the buffer's head, so they are stable while ``tready_i`` is low, and ``tvalid_o`` never waits
for ``tready_i``. ``tlast_o`` marks beat R - 1 of every record, counted by the read side. ``tkeep_o`` is
0xFF, except 0x0F on the last beat when C is odd. When ``tready_i`` stays high the beats of published
records leave one per cycle without gaps. The first beat of a record is valid on the output four
cycles after its publish at the earliest.

Run and reset
-------------

While ``cfg_i.run`` is low, input samples are accepted and discarded. When it falls, a record that has
not received its last sample is abandoned: its reservation is returned, it is never published, and
``record_o`` does not strobe for it. Records already published, and a record whose last sample was
taken, are still sent whole. The first record after ``cfg_i.run`` rises starts an epoch. The FIFO RAM
needs no clearing sweep, because the stream side reads only published beats.

A reset empties the FIFO and the output buffer, abandons a record on the stream, sets
``free_records_o`` to 32, and clears the gap count and the settling state. ``tvalid_o`` and ``tlast_o`` are low in reset, and ``in_ready_o`` is low in
reset and in the first cycle after it.

``overrun_o`` strobes if a pending write is overwritten, a record is reserved without room or the output
buffer overflows. These are design errors and the checker fails on any of them.

Tests
-----

The testbench ``dv/unit/framer/tb_btm_framer.sv`` sends records with random gaps between samples,
random flags and tags that count label and index as the grid does (N records a label, the epoch flag
on the first record after an apply or a start), drains the stream with random backpressure, and
compares every record bit-exactly with a model written from the interface document and this one
(``btm_framer_model_pkg``). The first zero to six records of every generation have an invalid sample
on one channel, and later runs of three invalid records check that settling does not reopen. It uses
``gap_o`` to learn which records were dropped and checks every decision against its own count of beats
written and sent. A dropped record must have found more than 31 x R beats outstanding, and a kept record
at most 31 x R + 4. In every cycle it checks that the slots held (32 - ``free_records_o``) lie between
the records outstanding with and without the four beats that the read side may hold ahead. The
checkers ``btm_framer_chk`` (input order, one tag per record, ready-low bound, FIFO counts,
``free_records_o`` against the reserved beats and the fit decision, a shadow of every beat that fails
on a publish before all beats are written and on a read of an unpublished beat) and ``btm_axis_chk``
(stability while stalled, TLAST at beat R - 1 of every record, no gap inside a record while the sink
takes beats, TKEEP, quiet in reset) are bound in every test.

===========  ===  ==============================================  =======  =======  ========  ======  ======
Test         C    Content                                         Records  Dropped  Settling  Cycles  Result
===========  ===  ==============================================  =======  =======  ========  ======  ======
framer_c1    1    65,540 records lost in a row (count saturates)  670      65,718   9         70,273  pass
framer_c2    2    random gaps between samples                     678      135      22        5,451   pass
framer_c7    7    odd C with the short last beat                  757      56       31        13,037  pass
framer_c8    8    back-to-back samples                            741      72       13        11,747  pass
framer_c128  128  default size (82 beats)                         357      48       25        68,372  pass
===========  ===  ==============================================  =======  =======  ========  ======  ======

The Records column counts the records checked on the stream, and Settling those among them with the
SETTLING flag. Each test runs as ``make test-framer_c1`` and so on, and the two runs with the proof's
properties bound as ``make test-framer_fv_c1`` and ``make test-framer_fv_c7``. The SymbiYosys proof
(``make formal``, tasks record, flow and reach) passes with ``free_records_o`` on the harness. Every test streams records under random
backpressure past the end of settling, fills the FIFO with the stream stalled and applies a new
configuration while it is full, runs six further epochs with one to twelve records per pulse and bursts
of backpressure, stops in the middle of a record while whole records wait in the FIFO and fills it
again afterwards, and resets with records in the FIFO and one on the stream, offering a sample in the
first cycle after reset. The cycle budgets in ``dv/unit/framer/unit.mk`` are about twice the counts
above, and each test runs in about a second.
