===============================================
Issue, Throttle and Register Units Design Notes
===============================================

1. Design
=========

Three units close the prediction path and control the block. ``wry_pfq``
turns batches into prefetch requests, ``wry_thr`` counts epochs and drives
the degree, sampled mode and the clock enables, and ``wry_csr`` holds the
registers, counters, partition commands and interrupts.

The units are split into the files below.

===================== =====================================================
File                  Contents
===================== =====================================================
``wry_pfq.sv``        line check, issue queue, probe tracking, credits
``wry_pfq_lbuf.sv``   32-line buffer between the ranking stage and the queue
``wry_pfq_mdpf.sv``   key lookups and metadata prefetch requests
``wry_thr.sv``        epoch counts, rule pipeline, sampling, clock enables
``wry_csr.sv``        APB decode, registers, commands, interrupts
``wry_csr_pmu.sv``    52 counters of 32 bits
===================== =====================================================

2. Issue queue
==============

2.1 Line handling
-----------------

Each batch is written into a 32-line buffer in the cycle it arrives. A
rotator places line *j* on a lane congruent to its slot, so a slot always
takes the same lane. Four lanes check up to four lines per cycle, the
buffered lines first and then the lines of the arriving batch, so a batch
that meets an empty buffer is checked in the cycle it arrives. Each lane
checks its line against the 64-entry recent filter, the queue of its class
and the lines that earlier lanes enqueue in the same cycle. An entry whose
probe hit still matches until the head drops it.

A checked line is dropped as flushed while sampled mode is active or was
active since the line arrived, as recent when it matches, and as queue full
when the queue entries and the lines enqueued by earlier lanes number 16.
Otherwise it is enqueued.

The buffer is sized for bursts. Its room is 36 − *B*, where *B* is the
number of lines held at the start of the cycle, because the four lanes free
their slots at the same edge. A batch that finds too little room keeps its
first lines and loses the rest, and ``obs_pfdrop_count_o`` gives their number
in the batch cycle. The lost lines are added to ``PF_CANDIDATES`` and
``PF_DROP_FULL``.

2.2 Queue and retirement
------------------------

Lines leave the queue only from its head, in enqueue order. A probe hit
marks its entry, and the entry is retired as a probe hit when it reaches the
head. The head is dropped when it is marked by a probe hit, when it is
marked flushed, or when it is stale. An entry is marked flushed in every
cycle in which sampled mode is active or its partition is fenced, starting
with the cycle it is enqueued. Each entry counts the edges since its enqueue,
saturating at 255.

``pf_valid_o`` and ``pf_o`` are registered from the entry that heads the
queue after the edge, so a request never names a line that is marked or
stale. The stale verdict of the head is registered at the same edge from the
same compare, so the head is judged by the limit of the previous cycle and
an ``ISSUE`` write cannot drop a line that is up on ``pf_valid_o``. The
translation queue takes a copy of the limit registered at that edge, so both
classes see a new limit from the same cycle. A request that is offered and
not taken counts as ready when the next request is registered, so it stays
up when the probe is switched on under it. A request falls without a
transfer when its line is dropped in the next cycle, or when a new
``CREDITS`` value leaves no credit (2.4). A withdrawn request is judged again
by the probe state of its entry.

Each lane has its own observation record for a line it drops, and the head
has one for an issue or a head drop, so no record waits for another. The
translation queue adds a sixth record. Records are registered, one cycle
after the decision.

2.3 Probe
---------

A pointer walks the queue in order and loads the probe request register,
which is held until ``probe_req_ready_i``. Every line is queued unprobed,
whatever the state of ``PROBE_EN``. While the probe is off, an unprobed
head is ready at once and the pointer stays at the oldest unprobed line, so
the lines still queued when the probe is switched on are probed before their
offer. An unprobed head can be up with the probe on only when the probe was
switched on under it. The pointer does not load the head while
``pf_valid_q`` is high, and probes it once a ``CREDITS`` write has withdrawn
it and ``pf_valid_q`` has fallen.

Only the pointer load looks at ``PROBE_EN``. Once it is cleared, a raised
request is still held until ``probe_req_ready_i``, the handshake still moves
its entry to probing, and answers still apply, so a requested or probing
entry waits for its answer and never becomes unprobed again. An unprobed
head is ready from the first edge at which ``PROBE_EN`` reads clear, and the
pointer waits at the oldest unprobed line for the probe to be switched on
again. A block built with the ``PROBE_EN`` parameter at 0 ties
``probe_active`` low, so every head is ready without a probe and a withdrawn
head is offered again unprobed.

Up to four probes are outstanding, counting the pending request. The slot of
every accepted probe is pushed into a four-entry FIFO, and its entry stores
the FIFO position. An answer applies only to an entry still waiting with
that position, so an answer for a dropped line is consumed without effect.
The probe request register, the FIFO and its count are clocked by ``clk_i``.
An answer in the cycle of its own request handshake would find the count at
zero and be ignored, and every later answer would then land on the line
before its own. *Wryneck-PF Interface and Method Datasheet*, section 2.3,
therefore requires the answer at least one cycle later, and the assertion
``pfq_probe_rsp_expected`` fails on an answer with no probe outstanding.

2.4 Credits
-----------

The unit counts the prefetches outstanding in ``outstanding_q``, five bits on
``clk_i``. A transfer adds one and a ``pf_credit_i`` pulse takes one away. A
pulse that finds the count at zero returns nothing and is ignored, also in
the cycle of a transfer. A credit is held while the count is below
``ISSUE.CREDITS``. An ``ISSUE`` write therefore acts on the credits only
through a new ``CREDITS`` value, and ``wry_csr`` sends no pulse for it. Every
transfer needs a credit, so the count never exceeds 31.

Two compares use the count. The request register is loaded at each edge
only if a credit is held after the edge, judged by the count after the
transfer and the pulse of the cycle against the ``CREDITS`` value of that
cycle. The offer is then gated by the credit held in the present cycle,
against the present ``CREDITS`` value. The table below gives the effect of
each event. For a write, *t* is the first cycle of the new value, which is
the cycle after the access cycle.

=====================  ========================================================
Event in cycle *t*     Request
=====================  ========================================================
Credit pulse           offered from *t* + 1 if the pulse brings the count below
                       ``CREDITS``
``CREDITS`` raised     offered from *t* + 1 if the count is below the new value
``CREDITS`` lowered    withdrawn in *t* if the count is not below the new
                       value, even when held by ``pf_ready_i``
=====================  ========================================================

A withdrawal is not a drop. The line stays at the head without a record and
is judged for staleness and flushes like any waiting head. The head can
never be dropped while ``pf_valid_q`` is high (``pfq_offer_kept``), because
the register is loaded only for a head that is neither marked nor stale.
A head withdrawn in the cycle a fence begins, or in its last fresh cycle, is
therefore dropped one cycle later, as it would be without the withdrawal.
Only a new
``CREDITS`` value can withdraw a request, because without a transfer the
count cannot rise, and ``pfq_credit_withdraw`` asserts this. The present
compare takes registers only and sits beside the fence lookup in front of
``pf_valid_o``. The compare for the request register follows the transfer,
in parallel with the head selection that the transfer already drives.

2.5 Metadata prefetch
---------------------

An issued line enters a four-entry lookup queue. The head queries the key
filter when the two-entry request queue towards the metadata cache has room
for the answer. A lookup that has waited ``ISSUE.MDPF_WAIT`` cycles, or that
finds the lookup queue full, is dropped and counted. A member answer builds
the request with the row index of the partition size in force at that time.

Each entry of the request queue keeps a flag that is set in any cycle in
which its partition is disabled. A flagged entry is discarded at the head
without a count, as is an entry whose partition is disabled when it reaches
the head. The flag covers a partition that is disabled, resized and enabled
again while the entry waits, because its row index may lie outside the new
size. A ``SIZE`` write is accepted only while the partition is disabled, so
no resize escapes the flag.

A disabled partition is checked ahead of the share, so
``share_drop_o`` stays low for a head whose partition is disabled in that
cycle. Neither discard is counted, because ``mdpf_drop`` is two bits wide and
already carries up to three drops per cycle. ``MDPF_EN`` gates only the push
into the lookup queue, so lookups and requests already queued drain after it
is cleared. The unit runs on ``clk_i`` and ignores sampled mode, so a lookup
of a line issued in the first cycle of sampled mode, or queued before it, is
made in sampled mode. The request queue has no time limit and the partition
commands of ``wry_csr`` do not wait for it.

2.6 Clocks and latency
----------------------

The line buffer, the queue entries and the recent filter run on the gated
clock. Credits, probe tracking, the request registers, metadata prefetch,
observation and counters run on ``clk_i``. ``idle_o`` is high when the
queue and the buffer are empty after the edge, and ``probe_idle_o`` when no
probe is pending or outstanding.

The first prefetch of a batch that meets an empty queue follows the cycles
below, counted from the cycle in which ``batch_valid_i`` is high.

===== ==============================================================
Cycle Step
===== ==============================================================
0     line check and enqueue, probe request registered at the edge
1     ``probe_req_valid_o`` high
2     probe answer, entry marked ready at the edge
3     ``pf_valid_o`` high
===== ==============================================================

Without the probe, ``pf_valid_o`` is high in cycle 1.

3. Throttle
===========

Every event that ``acc_valid_i`` marks takes a place in the epoch, whatever
its class, so an MMU event can end an epoch. The throttle keeps the counts
below, each saturating at 24 bits and cleared at the epoch end, which counts
the event that ends it.

The counts are listed below.

==================== ==========================================================
Count                Increments on
==================== ==========================================================
data useful          ``acc_valid_i`` of type 1 with ``acc_xlat_i`` low
data unused          ``acc_valid_i`` of type 2 with ``acc_xlat_i`` low
data trainings       ``upd_valid_i`` with outcome written or unchanged and
                     ``upd_res_i.xlat`` low
data matches         such a training with ``all_present`` set
translation useful   ``acc_valid_i`` of type 1 with ``acc_xlat_i`` high
translation unused   ``acc_valid_i`` of type 2 with ``acc_xlat_i`` high
==================== ==========================================================

Issued and late prefetches and the trainings and matches of the translation
class are not counted per epoch, because no rule reads them.

The rules of the epoch table are evaluated in four pipelined stages after
the epoch end, using shifts and adds for the ratios. The translation accuracy
has its own copy of the accuracy stages. The decision is applied in the fifth
cycle with the mode and degrees in force at that time. Every accepted write of
``METHOD``, marked by a one-cycle pulse from ``wry_csr``, reloads both degrees
from ``METHOD.DEGREE``, also when the value is unchanged, and takes precedence
over a decision in the same cycle. Reset loads both degrees with 2, the reset
value of ``METHOD.DEGREE``, and clears every count.

The mode and the data degree follow the data counts alone. An epoch without a
data training is never low or very low, so translation work can neither enter
nor leave sampled mode. The translation degree follows the table of the
*Wryneck-PF Translation Prefetching Specification*, section 7. It moves with
its own accuracy only while the block stays in full mode, is held across an
entry and while sampled, and is set to 1 with the data degree at an exit.

Whether an epoch was low is kept in one flop, updated at every epoch end
whether or not ``CTRL.THROTTLE_EN`` is set, and entry needs that flop and the
current epoch both low. An epoch decided in sampled mode is never low. The
epoch that ends after an exit started in sampled mode, because the exit takes
effect a few cycles into it, so a second flop marks it and it counts as not
low. Entry after an exit therefore needs the two epochs after that one to be
low.

The counter pulses ``useful``, ``late`` and ``unused`` are raised for data
events only, and ``x_useful`` and ``x_late`` for MMU events.
``mode_change`` counts every entry into and exit from sampled mode.

A clock enable falls only when its units report idle, sampled mode has been
active for a cycle and stays active. It rises at the edge that leaves
sampled mode. Both enables are registered, and the gate cell latches them.

4. Registers
============

4.1 APB timing
--------------

Read data is registered in the setup phase, so the read multiplexer never
follows a counter add in one cycle. ``pslverr_o`` is decoded in the access
phase from the current state. Counter pulses are registered before the add,
so a counter shows an event two cycles after its pulse.

4.2 Choices within the register map
-----------------------------------

The points below are not fixed by the register map and were chosen as
stated.

* An address with bits 1 to 0 nonzero is unmapped.
* Reads of ``CMD`` and ``PMU_CTRL`` return zero without an error.
* A ``CMD`` write with kind 0 or 3 is refused.
* ``FILTER.ROTATE`` and ``EPOCH_LEN`` written as zero are stored as one.
* ``PART_BASE`` and a ``PART_CFG`` that changes the size are refused unless
  the partition is disabled, idle and clean (interface section 6.4). A
  ``PART_CFG`` that enables a busy partition is refused. Disabling is always
  accepted.
* A queued bus-error invalidate counts as a command in progress.

4.3 Commands
------------

A command fences its partition at the write. Its walk is sent once two
cycles have passed and the event path of the partition is idle, so that
events accepted before the fence was visible are counted as busy. Completion
clears the fence, sets ``WALK_DONE`` and clears the key filter.

A bus error disables and fences its partition at once and queues an
invalidate, unless an invalidate of that partition is waiting for its walk.
Queued invalidates start, lowest partition first, when no command is in
progress. A partition with a queued invalidate stays fenced when an earlier
command on it completes.

5. Verification
===============

Each unit has a self-checking testbench with a fixed seed, run with
assertions on.

=========== ===============================================================
Test        Checks
=========== ===============================================================
unit-pfq    every line of every batch against an issue model of the
            interface rules, in phases for credits, ``CREDITS`` writes
            under held requests, slow probes with hits, staleness, recent
            hits, repeats of queued probe hits, full queue, batches larger
            than the free buffer, sampled periods, fences, lookups against
            a busy filter and the probe switched off, plus the three-cycle
            latency case and cases of ``CREDITS`` writes checked to the
            cycle
unit-thr    454 epochs of both classes against the epoch rule table,
            directed entry after two low epochs running, exit at degree 1
            and the epoch after an exit, epochs without a data training
            that keep the mode, translation events and trainings that
            neither enter nor leave sampled mode, every row of the
            translation degree table, ``METHOD`` reloads of both degrees,
            reset in an epoch, decay epoch, clock enables and counter pulses
            of each class
unit-csr    reset values, ``VERSION`` before and after a refused write,
            access in reset, clamping, error responses, W1C, commands with
            a busy event path, bus errors, counters with lost lines, shed
            batch triggers counted apart from ``BATCHES`` and cleared by
            ``PMU_CTRL``
=========== ===============================================================

The issue model takes the cycle of each line check from the design and
decides the outcome itself. It checks queue retirement, probe order,
credits and the fields of every metadata prefetch.
