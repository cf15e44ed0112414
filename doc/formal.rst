Formal proofs
=============

Thirteen proofs cover the properties that simulation misses most easily: the atomic configuration switch
of the registers, the job scheduler of the halfband engine, the holding buffer and serializer of the
modulator interface, the record FIFO of the framer, the stream schedulers of the sinc, the droop and the
final filter, the local configuration switch, the publication of the pair trim, the control of the
resampler and the grid token generator, and the capture FIFO and pending adjustments of the PTP unit.
Each proof has one harness module ``dv/formal/btm_<unit>_fv.sv`` that instantiates the unit at a small size, drives every input
freely under assumptions taken from the unit's documented interface, and states the properties. Each
proof has one SymbiYosys file ``dv/formal/btm_<unit>.sby``, whose tasks run in parallel.

Yosys reads the design with ``read_slang``, which takes only immediate assertions or a clocked
``assert property`` of one expression. Every property is therefore one expression, with the history it
needs kept in registers of the harness. The same properties are written as concurrent SVA in bound
checkers and run in Verilator (`Simulation of the same properties`_).

Running
-------

``make formal`` runs the proofs in parallel, each under a limit of 1,800 s of wall time
(``FORMAL_TIMEOUT``), and prints one line per proof followed by a count:

.. code-block:: text

   PASS regs (513s, epoch:PASS hold:PASS coef:PASS delay_engine:PASS delay_host:PASS stale:PASS reach:PASS)
   PASS halfband (349s, jobs_s1:PASS jobs_s2:PASS jobs_free_s2:PASS stream_s1:PASS reach_s1:PASS)
   PASS modif (343s, timed:PASS)
   PASS framer (76s, record:PASS flow:PASS reach:PASS)
   PASS local_cfg (46s, switch:PASS reach:PASS)
   PASS sinc (155s, sched:PASS bound:PASS reach:PASS)
   PASS droop (356s, sched:PASS bound:PASS reach:PASS)
   PASS final_fir (401s, sched:PASS bound:PASS)
   PASS pair_trim (283s, trim:PASS reach:PASS)
   PASS resampler (238s, order_s2:PASS window_s1:PASS reach_s1:PASS)
   PASS token (343s, ticks:PASS reach:PASS)
   PASS ptp_fifo (647s, order:PASS order16:PASS reach:PASS)
   PASS ptp_pending (7s, apply:PASS reach:PASS)
   13 passed, 0 failed

These times are from the two-core run of ``.ci/run`` on the present design (``verification.rst``, CI
time), where the thirteen proofs ran in parallel beside the coverage builds on two cores, so each
took several times its time on an idle host. The limit is generous because ``make ci`` runs the proofs
beside the coverage builds, and a proof that reaches it counts as failed.

A proof passes when every task passes. A task that fails or cannot be built makes the proof FAIL, and a
task that runs out of time or ends without a result makes it UNDECIDED. Both count as failed, and the
target then fails. Work directories are ``build/formal/proof/<unit>_<task>``, with a counterexample
trace in ``engine_0`` when a task fails.

Method
------

Unbounded proofs use ``abc pdr``, or k-induction with ``smtbmc yices`` where PDR does not converge within
the limit. An induction needs the harness to relate its own bookkeeping to the unit's state, so those
harnesses carry further assertions named ``lemma_*``. They are proved together with the properties and
are part of the result. Cover statements (``cover_*``, task ``reach``) show that the assumptions leave
the interesting behaviour reachable. Every harness starts in reset and allows reset again at any time.

Before PDR, the halfband proof maps its RAMs to flops, splits every net to single bits and deletes all
logic outside the cone of the assertions and assumptions, because the sample data would otherwise keep
about 11,000 flops in the model. The registers proof replaces the CRC network (``btm_regs_crc``) by a
free value (a cut point). This over-approximates the unit, so a pass still holds for the real CRC. The
data checks of the CRC are left to the register tests.

Registers
---------

``btm_regs`` at NumChannels = 2, NumModulators = 1, MaxTaps = 64. The harness is an APB4 manager (access
phase after setup, address, data and strobes held until PREADY, no strobes on reads) and a model of the
host view: shadow registers, APPLY_LABEL, the arm, the coefficient selection and group delays, all
updated by transfers that complete without PSLVERR, with byte strobes. A bank counts as possibly valid
from a COEF_CHECK until the next COEF_SELECT of it, COEF_DATA into it or write of its BANKn_CFG. The
framer is a model whose records start only while RUN is set and only with a generation that is still
live. Samples of the old generation are taken to be in flight from an apply that keeps RUN set until the
framer starts a record of the new generation. Pulses, labels, their source (``pulse_ptp_i``) and the
stamp of a generator pulse are free, except that the cycle counter steps by one without wrapping, a
generator pulse's stamp is held from the cycle before its ``pulse_valid_i`` and lies at least two
cycles before it (the time base's register and the generator's latency). The other fields of
``ptp_pulse_i`` are zero, so PTP mode refuses every period change.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``epoch_only_change``                 ``cfg_o`` and ``cfg_gen_o`` change only in a cycle with ``epoch_o``
``epoch_from_match``                  ``epoch_o`` follows an armed pulse whose label equals APPLY_LABEL
``epoch_atomic``                      at ``epoch_o`` every shadowed field equals the shadow of the apply
                                      cycle, the label is the pulse's, the generation is inverted, the new
                                      generation's copy equals ``cfg_o`` and the other keeps the old
                                      configuration
``epoch_active_generation``           ``cfg_o`` always equals ``cfg_gen_o`` of its own generation
``epoch_cfg_legal``                   rate at most 4, phase offset at most 399, pulse period 1 to 1000
``hold_old_generation``               while old samples are in flight there is no epoch and the old
                                      generation's configuration does not change
``hold_refused_apply``                a late label, or a matching label with N not whole, a rate above 4,
                                      RUN with a bank that cannot be valid, or old samples in flight, is
                                      followed by no epoch and an unchanged ``cfg_o``
``coef_write_unprotected``            ``coef_write_valid_o`` never names target 3 nor a target that was
                                      protected when the write completed
``delay_engine_read``                 a group delay read on the engine port returns, two cycles later, the
                                      active value, which takes the shadow value at the epoch
``delay_host_read``                   a host read of GROUP_DELAY[c] returns the shadow value
``stale_rule``                        the apply logic takes a pulse exactly when its source is TIME_SOURCE
                                      and it is not a generator pulse stamped before the latest set's
                                      strobe cycle
====================================  ======================================================================

The apply model of the other tasks takes the pulses that the unit's apply logic takes, and task
``stale`` proves those equal to the documented rule (``stale_rule``), by k-induction with ``smtbmc
yices`` at depth 8 with the lemma that the unit keeps the strobe cycle that the harness keeps. With the
rule written into the apply model itself PDR did not converge, because the unit judges the stamp a cycle
ahead of the pulse. Tasks ``epoch``, ``hold``, ``coef``, ``delay_engine`` and ``delay_host`` use ``abc
pdr`` and are unbounded. All pass. Task ``reach`` reaches an epoch with a new phase offset, a late apply,
a coefficient write, a nonzero group delay on the engine port and a stale generator pulse meeting an
armed apply. The proof takes about 120 s of wall time on an idle host.

Halfband engine
---------------

``btm_halfband`` at NumStreams = 1 and 2. Inputs follow the valid/ready rules and name existing streams,
and the outputs see free backpressure. In the steady configuration the unit runs from reset with one
rate (any code, a value above 4 acting as 4) and one generation, every input has that generation, and
the H6 inputs carry their number per stream in ``tag.index``. In task ``jobs_free_s2`` the configuration
is free in every cycle: run, rate, generation and the run bit of each generation may change at any time.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``queue_no_overrun``                  ``overrun_o`` is never raised
``queue_recirc_never_waits``          a recirculated job that is not of the last stage is started in its
                                      read slot whenever the engine is enabled
``job_pipeline_once``                 a job leaves the pipeline exactly when it was started PipeStages
                                      cycles earlier without a stop in between
``job_pop_once``                      every queue pop is one start or one discard, and every start one pop
``job_result_pushed``                 every result not killed by a stop goes into exactly one queue
``progress_droop_turn``               a ready droop head with no recirculated job ready is started, or waits
                                      for one H6 job and is started at its next ready slot
``progress_h6_turn``                  the same for a ready H6 head behind one droop job
``stream_local_owed``                 a local output of stream s is owed: inputs of s, divided by
                                      2^(r + 1), exceed the outputs already given
``stream_grid_owed``                  an H6 output of s is owed and carries the tag of input 2m + 1, m being
                                      its number among the outputs of s
``stream_none_lost``                  when every queue and the pipeline are empty, no output is owed
====================================  ======================================================================

Tasks ``jobs_s1``, ``jobs_s2`` (steady) and ``jobs_free_s2`` (free configuration) prove the ``queue_*``,
``job_*`` and ``progress_*`` properties by k-induction of depth 12, with lemmas on the jobs in flight
per destination, the reserved room of every queue and the turn flags. They are unbounded and pass. The
``stream_*`` properties are proved only bounded: task ``stream_s1`` runs ``abc bmc3`` to depth 24 from
reset at NumStreams = 1. That depth covers the first local and H6 outputs at rate 0 only. Task
``reach_s1`` reaches a recirculated start, a local output, a second H6 output and a droop start after an
H6 turn within 21 cycles. The proof takes 60 s of wall time.

Modulator interface
-------------------

Both holding buffers (``btm_modif_buffer``), the serializer (``btm_modif_serial``) and the detector
between them (``btm_modif_detect``) at NumChannels = 1, NumModulators = 2, with RUN set from reset. The
harness stands in for capture: each group has one slot per modulator period at its own fixed phase (0 to
399), labels count the slots, and group B may be one period late, so B's slot of an edge lies from 399
cycles before to 799 cycles after A's. Slot bits and the detector's inputs (settings, marks) are free.
``word_ready_i`` may be low for at most T = 5,100 - 2S = 5,096 cycles per round beyond the sinc's pace of
one word per two cycles, which is the bound stated in the modulator interface document.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``hold_not_overwritten``              neither buffer's nor the serializer's overrun is ever raised
``hold_read_once``                    a holding entry is read once after each copy, and a copy never meets
                                      an entry not yet read
``round_in_order``                    a round issues its streams in order, and the next round starts only
                                      after all S were issued
``word_stream_order``                 words reach the sinc in stream order 0 to S - 1, round after round
====================================  ======================================================================

Task ``timed`` proves all four by k-induction of depth 8 with ``smtbmc yices``. The lemmas tie the time
since each group's last copy to the slot count and phase, bound the time since the round start by the
stall count plus two cycles per word moved, and follow every word's stream through the detector stages
and the output queue. The proof is unbounded and passes in 49 s. With the stall limit raised to 6,300
cycles the induction fails, so the stated bound is what the proof relies on.

Framer
------

``btm_framer`` (with ``btm_framer_fifo``) at NumChannels = 3, so a record has R = 5 beats and the ring
160 beats in 32 slots, the full depth of the shipped FIFO. Input samples follow the valid/ready rules,
and RUN, the generation configuration and ``tready_i`` are free in every cycle. The harness observes the
RAM ports of the FIFO and keeps its own count of reserved beats by the rule in the framer document.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``record_drop_strobe``                ``gap_o`` strobes exactly for a record whose first sample finds more
                                      than 31 x R beats reserved and not yet read
``record_drop_count``                 the header of the next record written carries the number of records
                                      lost before it (saturating at 65,535) and the GAP flag
``record_slot_free``                  a kept record's slot holds no published beat not yet read
``record_write_once``                 every RAM write lands inside the slot of the record in progress, and
                                      each beat is written once
``record_publish_complete``           a record is published only when all its R beats are written
``record_publish_after_last``         only a record whose last sample was taken is published
``record_publish_bound``              it is published at most 12 cycles after its last sample
``record_read_published``             reads take published beats only, in ring order
``flow_no_overrun``                   ``overrun_o`` is never raised
``flow_ready_low_bound``              ``in_ready_o`` is never low for more than 12 cycles in a row while
                                      RUN is set
====================================  ======================================================================

Task ``record`` proves the ``record_*`` properties by k-induction of depth 16 and task ``flow`` the
``flow_*`` properties with ``abc pdr``. Both are unbounded and pass. Task ``reach`` publishes a record
within 12 cycles and abandons one by a stop within 4. A drop needs 31 records in the FIFO, beyond the
reach of a cover trace, so drops are reached in simulation only. The proof takes 5 s.

Simulation of the same properties
---------------------------------

Every property above runs as concurrent SVA in Verilator. Where a unit's own checker already asserts it,
that assertion stands: ``btm_regs_chk`` (changes only at the epoch, own generation, legal configuration),
``btm_halfband_chk`` (no overrun, pipeline and pop conservation), ``btm_modif_buffer_chk``
(``hold_not_overwritten``, ``hold_read_once``) and ``btm_framer_chk`` (publish complete, read of
published beats, no overrun, ready-low bound). The others are in checkers of their own, bound like the
rest and compiled into the units' testbenches:

=================================  ========================================  ==========================================
Checker                            Bound to                                  Tests (``make test-<name>``)
=================================  ========================================  ==========================================
``btm_regs_fv_chk``                ``btm_regs``                              ``regs_fv_apply``, ``regs_fv_coef``,
                                                                             ``regs_fv_reset_traffic``,
                                                                             ``regs_fv_apb_random``
``btm_halfband_fv_chk``            ``btm_halfband``                          ``halfband_fv_s256_r1``, ``halfband_fv_s1``
``btm_modif_fv_chk``               ``btm_modif_serial``                      ``modif_fv_backpressure``,
                                                                             ``modif_fv_reset``
``btm_framer_fv_chk``              ``btm_framer``                            ``framer_fv_c1``, ``framer_fv_c7``
=================================  ========================================  ==========================================

The tests are registered in ``dv/formal/formal.mk`` and reuse the units' testbenches and arguments. All
ten pass. In simulation the per-stream counts of the halfband checker stay armed only until the first
change of run, rate or generation, and the modulator interface checker restarts its stream order after
a stop. Each of these assertions was seen to fail in its unit's testbench once its expression was inverted
(the recirculation assertion at rate 3, since at rate 1 no recirculated job recirculates again).

Not proved
----------

* Registers: the CRC itself (cut), the counters, interrupts and every register outside the
  configuration and coefficient path. Reachability of old samples in flight needs a loaded bank, about 70
  cycles of APB traffic, and is shown in simulation only.
* Halfband engine: the arithmetic, and whether a job completes a pair, which comes from the window RAM.
  The per-stream counts are bounded to 24 cycles at NumStreams = 1, so they say nothing beyond the first
  outputs at rate 0. Progress is proved as the arbiter's turn order, not as a number of cycles, and the
  cycle bound per queue head is asserted in simulation by ``btm_halfband_chk``.
* Modulator interface: capture, clocks, pulses, the detector's arithmetic and the word contents (only
  the stream order is followed). Phase offset changes are left out, so the skipped edge that the stall
  bound also allows for is not in the proof, and so are stops and more than one channel.
* Framer: the record contents other than the gap count and flag, the AXI4-Stream side beyond the RAM
  reads, and channel counts other than 3.

A coefficient write that completes in the cycle of an apply that starts the data path is judged against
the configuration of that cycle, as the interface document states, so a write to the resampler
prototype can reach ``coef_write_valid_o`` in the first cycle with RUN set. ``coef_write_unprotected``
judges protection when the write completes and so accepts it. An engine that asserts that no prototype
write arrives while RUN is set would see it.

Schedulers, local switch and pair trim
--------------------------------------

Five further proofs cover the engines that serve many streams from one schedule and the two hand-overs
between local and grid time. They follow the harness pattern above. Where no induction closed, the proof
is a bounded check from reset and states its depth. The proofs run as ``make formal`` with the others.
The wall times below are from one run of ``make formal`` with these four proofs in parallel, on a machine
shared with simulations and a layout run (load average about 30 on 8 cores), so the CPU time of all tasks
of a proof, from separate runs, is given as well. The pair trim row is from the run of all eleven proofs
given under Running, with its CPU time from the same run.

=============  ============================================  ======================  ===========  ========
Proof          Tasks (engine)                                Result                  Wall time    CPU time
=============  ============================================  ======================  ===========  ========
``local_cfg``  ``switch`` (abc pdr), ``reach``               unbounded, pass         88 s         7 s
``sinc``       ``sched`` (abc bmc3, depth 28), ``bound``     ``bound`` unbounded,    188 s        39 s
               (k-induction, depth 12), ``reach``            ``sched`` bounded,
                                                             pass
``droop``      ``sched``, ``bound`` (abc bmc3, depth 28),    bounded, pass           356 s        137 s
               ``reach``
``final_fir``  ``sched``, ``bound`` (abc bmc3, depth 90)     bounded, pass           413 s        111 s
``pair_trim``  ``trim`` (k-induction, depth 6), ``reach``    unbounded, pass         1,064 s      108 s
=============  ============================================  ======================  ===========  ========

Sinc and droop schedulers
^^^^^^^^^^^^^^^^^^^^^^^^^

``btm_sinc`` and ``btm_droop`` at NumStreams = 2. Words and samples follow the valid/ready rules and name
existing streams, RUN is free in every cycle, and the output sees free backpressure (``sched``) or is
always ready (``bound``). The harness numbers the inputs processed (taken while RUN is set) and keeps
the stream and the generation bit of each, which it lets the solver choose, so a lost, repeated or
reordered output shows up as a wrong tag. For the droop an output is owed for every second input of a
stream since its clear (reset or RUN rising), and the generation changes only on the first input of a
pair, which is the rule the local switch guarantees.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``sched_owed``                        every output is owed to its stream and carries the stream and tag of
                                      the oldest input owed (sinc: the oldest input of all, which keeps
                                      every stream in order)
``sched_credit``                      at most 8 outputs are owed, and ``overrun_o`` stays low
``sched_none_lost``                   an output owed is offered once 9 cycles have passed without a
                                      transfer on either side
``sched_latency``                     with the output always ready, an output is given at most 8 cycles
                                      after its input (for the droop, the second input of its pair)
``sched_wait``                        with the output always ready and RUN set for more than S + 5 (sinc)
                                      or S + 3 (droop) cycles, an offered input waits at most 5 (sinc) or 3
                                      (droop) cycles
====================================  ======================================================================

The sinc ``bound`` task proves all five with the output ready by k-induction of depth 12. Its lemmas tie
the harness count to the credit counter, the queue count and the pipeline valid bits, and the queue
entries, in order, to the harness's oldest owed inputs. With free backpressure the same induction does
not finish within 10 minutes and PDR does not converge within 400 s, so ``sched`` is bounded to 28 cycles
from reset. That depth covers both clears, a run restart, same-stream hazards and outputs of both
streams, but not a full output queue, which needs about 30 cycles. The droop tasks are bounded to 28
cycles, which covers the first outputs of both streams. Task ``reach`` shows an output held with an input
waiting, a same-stream wait of the full bound, an output of stream 1 and an output after a restart.

Final filter scheduler
^^^^^^^^^^^^^^^^^^^^^^

``btm_final_fir`` at NumChannels = 1, MaxTaps = 64 (the shortest legal size, so every bank has L = 64 and
K = 32 in linear and 64 in minimum phase). RUN is set from reset, generation g always uses bank g, and
the mode of each bank is fixed but free. The generation of each tick is free, so both banks and both
modes appear. Inputs arrive one per channel per tick in channel order. The harness follows the tick
parity and keeps the time tag's ``step`` bit of every odd input as its tag. The clearing sweep takes 32
cycles, which is why the depth is 90.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``sched_owed``                        every output is owed, comes in channel order and carries the tag of
                                      its odd input
``sched_no_overrun``                  ``overrun_o`` stays low
``sched_none_lost``                   an output owed is offered within 2C + L + 12 cycles without a
                                      transfer
``sched_first_bound``                 with the output always ready, an odd tick whose first sample meets an
                                      idle lane gives its first output at most K + 12 cycles after it
``sched_tick_bound``                  under the same condition, with the tick offered back to back, its
                                      last output comes at most C x K + 12 cycles after its first sample
====================================  ======================================================================

Both tasks pass to depth 90. That reaches the first outputs of a linear-phase tick after the sweep,
so ``sched_first_bound`` and ``sched_tick_bound`` are exercised there only for linear phase. Minimum
phase, several channels, both banks in one run and a stalled output are reached in simulation only,
where ``btm_final_fir_chk`` asserts the same properties and covers them.

Local configuration switch
^^^^^^^^^^^^^^^^^^^^^^^^^^

``btm_local_cfg`` with every input free: the active configuration, the modulator period and phase, and
``gen_done_i``. The harness keeps its own record of a done strobe since the last switch, in the form the
modulator interface document gives it.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``local_reset_value``                 in reset ``cfg_local_o`` is the reset configuration
``local_run_follows``                 ``local_run_o`` equals ``cfg_local_o.run``
``local_after_done``                  a running configuration is left only after a ``gen_done_i`` strobe
                                      since the last switch (the switch cycle included)
``local_at_switch_point``             ``cfg_local_o`` changes only in the cycle after a switch point
``local_whole``                       a change brings a new generation and the whole active configuration
                                      of the switch cycle
``local_word_block``                  the switch cycle lies in a period that is a multiple of 1,024, so
                                      every local stage starts the new generation on the same word, a
                                      multiple of 64
``local_switch_taken``                a switch that the rule allows is never missed
====================================  ======================================================================

Task ``switch`` proves them with ``abc pdr``. Since every local stage reads the one registered
``cfg_local_o``, a single change at one switch point is what makes them all switch on the same sample.
Task ``reach`` covers a start, a stop, a switch while running and a switch point that waits for the
strobe.

Pair trim publication
^^^^^^^^^^^^^^^^^^^^^

``btm_pair_lms`` at NumChannels = 1, driven as the pair unit drives it (RUN sampled one cycle
earlier, its rising edge as the start). Pairs come only while running and outside the sweep, in
channel order, never in consecutive cycles and never before the previous pair of the channel was
written back. The trim value written at a block end is cut to a free value (the multipliers and the
reciprocal are black boxes), so the proof holds for any trim the loop computes. Trim reads are free
within the lead 0 <= floor(m/2) - q <= K of the grid document.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``trim_publish_block``                a slot is written exactly at the write-back of a tick n with n mod 16
                                      = 15, for that channel, into slot floor(n/16) mod 2 only
``trim_read_published``               a read of block b finds in slot b mod 2 the value of block b - 2
                                      (block numbers modulo 2^11), or the cleared slot for b = 0 and 1
                                      before the first publication
``trim_read_value``                   ``trim_o``, two cycles after a read, equals the value published at the
                                      end of block floor(m/32) - 2, or 0 for blocks 0 and 1, while stopped
                                      or during the sweep
====================================  ======================================================================

RUN is set from reset, so every run starts with the sweep of a reset. Task ``trim`` proves the three
properties by k-induction of depth 6 with ``smtbmc yices``, and the proof is unbounded. Its lemmas
state that:

* during the sweep the harness and the unit are in the state of reset (no tick in flight, no count, no
  block tick, no slot recorded), and outside it RUN has been sampled;
* at most one tick is in flight, exactly while the harness holds a pair pending, and its publish and
  slot bits and the unit's block tick counter follow from the harness's count q of write-backs;
* each slot holds the value recorded for it, or 0 while none is recorded;
* after one publication the slot of block floor(q/16) - 1 holds that block, and after two the other
  slot holds block floor(q/16) - 2, with block numbers taken modulo 2^11 like those of the reads.

The harness counts publications up to two, so the lemmas stay true when the 16-bit count wraps. The base
case of depth 6 reaches no block end, so publication is covered by the induction step alone. Task
``reach`` covers a read while running after a write-back at step 20 and a second write-back at step 35.
Three copies of the unit, each with one fault, failed the proof: a read that took the slot from bit 4 of
its tick instead of bit 5 (``trim_read_value``), a publication at tick 14 of a block
(``lemma_flight_match``) and a publication into the other slot (``lemma_flight_match``, in the base case
at step 5).

Simulation of these properties
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The properties are also written as concurrent SVA in the units' own checkers and run by their unit
tests: ``btm_sinc_chk`` and ``btm_droop_chk`` (``sched_*`` per stream, with the wait bound only while
fewer than 7 outputs are owed and the latency bound only for inputs taken more than 16 cycles after
the output was last held), ``btm_final_fir_chk`` (``sched_*``, armed from the end of a sweep that finds
no result pending, and the bounds only on an odd tick that meets an idle lane, whose other samples are
offered without a gap and whose output is never held, as the proof assumes), ``btm_local_cfg_chk``
(``local_after_done``, ``local_new_generation``) and ``btm_pair_lms_chk`` (``trim_publish_block``,
``trim_read_published``, ``trim_read_value``, in the same form as the harness). The checkers also
cover both banks in both modes, a stalled input and output, a full droop queue with the input waiting,
a tick served without a stall up to the last channel, a read at a publication and a read of block 2.
The tests are listed in ``FORMAL_SIM_TESTS`` of ``dv/formal/formal.mk``. These passed with the
assertions: ``local_cfg_switch``, ``local_cfg_random``, ``sinc_s1``, ``sinc_s5``, ``sinc_s256``,
``droop_s1``, ``droop_s5``, ``droop_s256``, ``final_fir_lin64_c3``, ``final_fir_stall_c3``,
``final_fir_t64_c1``, ``pair_lms_restart``, ``pair_lms_c1``, ``pair_lms_lead``, ``pair_lms_converge``
and ``top_smoke``.

Two short tests reach the points that the others miss. ``droop_full_s1`` and ``droop_full_s5`` hold
the droop's output low until the input has waited 40 cycles, six times. Each time 8 outputs are owed,
none was given, and the inputs taken equal 16 plus the change in the number of streams with an odd
input count, because every processed input holds a credit until its output or its drop. After the
release no input is taken before the first output. ``final_fir_clean_c3`` sends 40 ticks of three
channels, 400 cycles apart, with the output always ready and ``+check_ready``, and checks that the
first output of a tick comes at most K + 12 and the last at most C x K + 12 cycles after its first
sample. At K = 64 it measured 76 and 204 cycles, both on the bound.

Until that test the final filter's checker armed its bounds at no tick, because it required an empty
list of owed outputs after the tick's first sample had already been added to it, so
``sched_first_bound`` and ``sched_tick_bound`` never ran in simulation. Its condition for a clean tick
also cleared on any cycle with ``in_ready_o`` low, or without input once an output had left, which no
tick can avoid. Both are corrected. With both bounds lowered by one cycle, ``sched_first_bound``
failed first in ``final_fir_clean_c3``. With its comparison inverted, ``sched_owed`` of the final filter
failed in ``final_fir_stall_c3``, and ``trim_read_value``, ``trim_read_published`` and
``trim_publish_block`` each failed in ``pair_lms_c1``, so these are armed in those tests. A copy of the
droop whose input waited at 7 credits failed ``droop_full_s1``, on the checker's ``sched_wait``
before the test's own count. The other assertions were not checked
this way.

Not proved
^^^^^^^^^^

* Sinc: the full output queue with free backpressure (bounded to 28 cycles), the sample values and
  flags, injection.
* Droop: everything beyond 28 cycles from reset, so neither a full queue nor a long run, and the
  sample values.
* Final filter: one channel, so the channel order is checked in simulation only. Minimum phase, the
  bounds of a whole tick beyond 90 cycles from reset, stops, coefficient writes and bank switches while
  running, and the arithmetic are not proved either.
* Local switch: the stages themselves. The proof shows one change of the one register they all read.
* Pair trim: more than one channel, a stop and a restart of RUN (reads while stopped are proved only in
  the cycle of the start), and the trim value itself, which is a free value at the write-back. In
  simulation the value is compared with the loop's own trim at the write-back, not with a model.

Resampler and grid token generator
----------------------------------

Two further proofs cover the resampler's handling of windows and generation starts and the grid token
generator's walk over the context FIFO. Both units carry wide arithmetic that has no part in these
properties, so each harness makes it a cut point, a free value in every cycle. Both proofs are
bounded, because an induction would need lemmas over the position pipeline and the setup buffers, and
the depth of each task is stated below.

Resampler
^^^^^^^^^

``btm_resampler`` at NumChannels = 1 with NumModulators = 1 (task suffix ``s1``) or 2 (``s2``), and
both generations at rate 0. The sum u_s of the position pipeline (stage 10) and the sample and flags of
the datapath are cut points. The check pass therefore works with a free n, p and lambda for every
stream and pass, limited to -64 <= n <= 63, while its counts, window tests, setup records, issue order
and history addressing are those of the design. The harness follows the unit's interface: inputs at
most one in two cycles, a stream moves to the other generation only after that generation's strobe
is the later one, a start strobe of a generation comes only when the last token of each generation
has been output and never within two cycles after an input of its own generation, tokens are held
while stalled, and ``out_ready_i`` and ``framer_free_records_i`` are free. No coefficient is written.
The harness keeps, for every history slot, the index, generation and start number of the input whose
write reached the bank, and for every setup buffer the n and count of each stream.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``issue_once``                        tap 0 of a stream issues only for a started token, in stream order,
                                      once per stream
``issue_complete``                    a token starts only after every stream of the previous one issued
``output_from_issue``                 every datapath result follows an issue, in stream order
``output_order``                      outputs are offered in stream order
``history_write_wait``                a history write waits at most 2 cycles for its bank
``history_write_kept``                no history write queue overflows
``window_arrived``                    every tap read belongs to a window whose input n + 8 had arrived
                                      at the check (d >= 0)
``window_slot``                       tap t reads the slot of input n + 8 - t
``window_taps``                       tap t is used exactly when input n + 8 - t is held (age d + t at
                                      most 30 and below the count)
``window_input``                      a used tap finds input n + 8 - t of the token's generation and of
                                      its current start, when the stream has had at most one input
                                      since its check
====================================  ======================================================================

Task ``order_s2`` proves the ``issue_*``, ``output_*`` and ``history_*`` properties with ``abc bmc3`` to
depth 44 from reset, and task ``window_s1`` the ``window_*`` properties to depth 30. A token starts at
step 22 at the earliest, so ``order_s2`` covers the issue of both streams of the first token and its
first outputs, and ``window_s1`` the first taps of the first token only. Task ``reach_s1`` reaches a
used tap other than tap 0 at step 27. A separate cover run at NumModulators = 1 reached the last output
of the first token at step 53 in about 4 minutes, too long for the target, so it is not part of it. The
condition of ``window_input`` is the pacing rule under Bounds in the resampler document, which the proof
does not assume. Indices are compared modulo 2^8, which cannot alias within the depth. Both tasks pass.
The wall times of one run each, on an 8-core host shared with other builds, were 57 s for ``order_s2``,
115 s for ``window_s1`` and 39 s for ``reach_s1``. A copy of the unit that advanced the issue by two
streams instead of one failed ``issue_once`` at step 41, and one that read tap t from slot n + 8 + t
failed ``window_slot``.

Grid token generator
^^^^^^^^^^^^^^^^^^^^

``btm_token_gen`` with ``btm_ctx_fifo`` at the shipped depth of 128 contexts. The context RAM is a
cut point: its read data carry the interval length, RUN and rate that were pushed into the slot read,
and any value in every other field, with a bank delay below 3 ticks. The position and slewing
arithmetic of the datapath are cut points too. Pushed contexts have at most 64 base ticks, a running
context holds whole records (a multiple of 4 x 2^r base ticks), the rate is at most 4 and stays the
same within a generation until a context with RUN clear, and ``token_ready_i`` is free.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``tick_capture_run``                  the tick side runs a context exactly when it was pushed with RUN set
                                      and has ticks at its rate
``tick_running``                      a tick is issued only for such a context, so a stopped generation
                                      gives no token
``tick_within``                       no tick beyond the interval's 4N
``tick_all``                          the interval closes exactly at its 4N-th tick
``tick_index``                        tick m of an interval carries index m / 4, so indices are contiguous
``pop_after_last``                    the head is popped only at its last tick or as a context without
                                      ticks
``pop_not_projected``                 the head is never popped while the projected side holds it
``projected_held``                    the projected context is always held
``last_next_held``                    the next context is held when a last tick is issued
``token_from_tick``                   every token offered comes from an issued tick
``token_in_order``                    tokens leave in issue order with the issue's index, generation and
                                      last flag, one per tick
``token_no_overrun``                  ``overrun_o`` is never raised
====================================  ======================================================================

Task ``ticks`` proves all of them with ``abc bmc3`` to depth 22 from reset. The first interval can end
at step 15, so the depth covers the ticks and pop of a first interval, the walk of the projected side
and the first tokens at the port, which the nine stages of the datapath (with the drift product) bring
there two steps later than its earlier seven. Task ``reach`` drops a context without ticks at step 5,
ends an interval at step 15 and offers a token with index 1 at step 22. Both pass with the drift
product in the datapath (``make formal FORMAL_PROOFS=token``). Before it, with a depth of 20, they took
142 s and 101 s of wall time on the same shared host. A copy of the generator that closed each interval one tick early failed
``tick_all`` at step 14.

``make formal FORMAL_PROOFS="resampler token"`` ran both proofs in parallel on that host and passed
them in 167 s each.

The properties run as concurrent SVA in Verilator in ``btm_resampler_chk`` and ``btm_token_gen_chk``,
which are bound in every test of the two units. Properties that those checkers already asserted stand
as they were (``out_order``, ``bank_wait_bound``, ``no_overrun``, ``start_all_checked``,
``ticks_per_interval``, ``no_tick_beyond_interval``, ``last_sees_next``, ``projected_present``), and the
others were added. In simulation ``window_input`` is asserted without its condition, and the history
record is kept at the count write. The tests listed in ``dv/formal/formal.mk`` for ``make formal-sim``
are resampler_ratio, resampler_generation, resampler_restart, resampler_wrap, token_rate0,
token_epochs, token_reset and token_field, and every test of both units passes with the added
assertions. Not proved for these units: any behaviour beyond the stated depths, rates other than 0 in
the resampler, the arithmetic of positions, coefficients and slews, the pacing rule, and bank delays of
3 ticks or more.

PTP capture FIFO and pending adjustments
----------------------------------------

Two proofs cover the control of the PTP unit (``btm_ptp``): the order and count of its capture FIFO,
and the rule by which a pending step, addend or synchronized bit is applied at a crossing. The clock
arithmetic, the stamps and the generator's division are checked in simulation only.

Capture FIFO
^^^^^^^^^^^^

``btm_ptp_fifo`` at a depth of 4 entries of 5 bits (task ``order``) and at the shipped depth of 16
entries of 6 bits (task ``order16``). Both push requests and the pop are free in every cycle. The harness
writes into every entry its own number in the order of writing, input 0 before input 1, and counts the
entries written and popped.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``fifo_count``                        the count equals the entries written less the entries popped
``fifo_bound``                        the count never exceeds the depth
``fifo_head_order``                   while the FIFO holds an entry, the head is the oldest entry not
                                      yet popped
``fifo_empty_zero``                   an empty FIFO shows a zero head
``fifo_ready_first``                  input 0 is taken exactly when a slot is free, counting the slot that
                                      a pop in the same cycle frees
``fifo_ready_second``                 input 1 is taken exactly when a slot is left after input 0
====================================  ======================================================================

Both tasks are unbounded proofs with ``abc pdr``. Task ``order`` takes about 2 s and ``order16`` about
220 s. Task ``reach`` covers two entries written with a pop in the cycle that fills the FIFO, and both
inputs arriving at a full FIFO. A copy of the FIFO that took input 1 whenever one slot was free, without
counting input 0's entry, failed ``fifo_bound`` and ``fifo_head_order`` at step 6.

Pending adjustments
^^^^^^^^^^^^^^^^^^^

``btm_ptp_pending`` holds the pending copy of one kind of adjustment. It is instantiated once for the
step, the addend and the synchronized bit, so the proof of one 4-bit copy covers all three. The write
strobe, the discard (a set, for the step) and the crossing are free inputs, so crossings may also come
in consecutive cycles. Each write carries its own number. The harness keeps a reference of two slots:
the latest write strobed two or more cycles ago and not yet applied (due), and the write of the cycle
before (young). A crossing applies the due write and keeps the young one.

====================================  ======================================================================
Property                              Statement
====================================  ======================================================================
``pending_apply_due``                 a crossing applies an adjustment exactly when a write is due
``pending_apply_value``               the adjustment applied is the due write, so a later write of the
                                      same kind replaces an earlier one, a write of the cycle before the
                                      crossing waits for the next, and no write is applied twice
``pending_status``                    the pending status is high exactly while a write is due or young
``pending_status_value``              the pending value is the young write, or else the due one
====================================  ======================================================================

Task ``apply`` is an unbounded proof with ``abc pdr`` and takes under a second. Task ``reach`` covers a
crossing that applies a due write while a young one waits, and a second application. A copy that did
not clear the eligible copy at a crossing failed ``pending_apply_due`` at step 5.

The same rules run as concurrent SVA in ``btm_ptp_chk``, bound into ``btm_ptp``, on the three copies at
once (``pending_apply_due``, ``pending_status``), together with the FIFO count and bound, the resolved
nanoseconds of the clock, the time read and the head entry (below 10^9), one pulse exactly 10 cycles
after each crossing, and ``applied_o`` with the pulse of a crossing that applied an adjustment. Not
proved: the clock, the stamps, the target and the pulse fields, and the crossing rule itself (which
cycle is a crossing), since the crossing is a free input of the pending proof.
