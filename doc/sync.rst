Dump side: bit sync, secondary sync and interval alignment
==========================================================

``csl_sync`` is the first reader of the dump queue. It takes every entry in
order (dumps, start markers and apply markers), updates that channel's
synchronisation state, attaches the result as a ``csl_sync_info_t`` and
passes the entry on to the loop unit unchanged. When a channel has found its
bit or secondary-code edge, the unit posts one alignment entry into the
pending update file, and the tracking path then lines the channel's intervals
up with that edge. Everything below is defined by the order of the entries
and the sample counts they carry, so the reference model needs no cycle
timing.

A channel takes part according to its ``align`` setup field:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``align``
     - Behaviour
   * - code (0)
     - No sync work. Intervals count code epochs from the arm epoch, and the
       sync fields of every dump are 0
   * - bit (1)
     - 1-epoch intervals until bit sync, bit-sync histogram on the prompt
       signs, then intervals of ``interval_epochs`` starting on bit edges
   * - secondary (2)
     - 1-epoch intervals until secondary sync, secondary-code correlation on
       the prompt signs, then intervals of ``interval_epochs`` starting on
       secondary-code edges, with the replica's secondary codes restarted at
       that edge

Per-channel state
-----------------

Each channel has one word in a single-port SRAM and one valid flop. The valid
flops are cleared by reset, so nothing in the SRAM is trusted after reset.
A start marker writes the whole word: the marker's generation and
``sync_cfg``, and every counter, flag, bin and sign register cleared,
including the alignment version. It also sets the valid flop. An entry of a channel whose valid flop is clear, or whose
generation differs from the word's, is passed on with an all-zero
``csl_sync_info_t``, changes nothing and posts nothing.

An apply marker of the stored generation replaces the stored ``sync_cfg`` with
the marker's. If its field mask names ``ST_INTERVAL`` (bit 3) or ``ST_SYNC``
(bit 13), the sync state restarts as at a start, keeping the generation, and
the alignment version is flipped. On the tracking side such a commit also
clears the channel's alignment and flips its own copy of the alignment
version (see below), so the channel returns to 1-epoch intervals and searches
again.

Markers always leave with an all-zero ``csl_sync_info_t``.

Sync dumps
----------

A dump is a sync dump when its generation matches, it is not marked last, its
``align`` is bit or secondary, and its ``aligned`` flag is clear. Such a
dump always covers exactly one code epoch. Every other dump of a valid
channel leaves the state unchanged and carries the current status flags.

The prompt sign of a sync dump is ``s = 1`` when the 24-bit I sum of the
selected prompt is negative, and ``s = 0`` otherwise (zero counts as
positive). The selected prompt is the pilot prompt P when ``ST_SYNC.USE_DATA``
is 0 and the data prompt DP when it is 1. We use the I sum only, so the
carrier loop must be in phase lock for the signs to mean anything.

Sync dumps of one channel are numbered ``n = 0, 1, 2, ...`` in order from the
start marker (or restart). Each covers one epoch and none is skipped, so dump
``n`` closes at the boundary that opens the epoch of dump ``n + 1``. After a
start, ``n`` is also the epoch count since the arm epoch.

A dump dropped at a full queue breaks this numbering, and the next dump of
the channel carries ``gap``. A sync dump with ``gap`` set therefore restarts
the search before it is counted, as an apply marker naming ``ST_SYNC`` does
but without flipping the alignment version, and becomes dump ``n = 0`` of the
new search. Its flags read clear from that dump on. A dump with ``gap`` that
is not a sync dump changes nothing, because an aligned channel no longer
needs the numbering.

Bit sync
--------

The bit length ``L`` is ``ST_SYNC.BIT_LEN``, with 0 and every value above 20
read as 20 (C/A and L1 data). The histogram has ``L`` bins of 8 bits, each
saturating at 255.
Dump ``n`` has the bit position ``p(n) = n mod L``, kept as a counter that
wraps, so no divide is needed.

For every sync dump of a bit-aligned channel, before bit sync and before a
failure:

#. If ``n > 0`` and ``s(n) != s(n - 1)``, bin ``p(n)`` is incremented. A
   change in bin ``p`` means a sign change between the epoch before and the
   epoch at position ``p``, so a bit edge opens the epochs of that position.
#. The largest bin ``m1`` is found, the lowest position winning a tie, and
   ``S`` is the sum of all ``L`` bins.
#. Bit sync is declared on this dump when both of these hold:

   .. code-block:: none

      m1 >= BIT_COUNT
      (8 L + BIT_MARGIN) * m1 >= (8 + BIT_MARGIN) * S

   The edge position ``E`` is the winning bin.

The second test asks that the best bin lead the mean of the other ``L - 1``
bins by ``BIT_MARGIN`` eighths of that mean, that is
``m1 >= (1 + BIT_MARGIN / 8) (S - m1) / (L - 1)``, multiplied out so that no
divide is needed. With ``L = 1`` it always holds, and the channel declares
when its one bin reaches ``BIT_COUNT``.

For example, C/A with its bit edges at the start of epochs 7, 27, 47 and so
on: every data bit change adds one to bin 7, while sign errors spread a few
counts over all twenty bins. With the reset values (``BIT_COUNT`` 16,
``BIT_MARGIN`` 10, a lead of 2.25 times the mean) the channel declares on the
dump where bin 7 reaches 16 while the other nineteen bins hold 135 counts or
fewer between them.

We compare against the mean of the other bins, not against the runner-up,
because of noise. With no signal every bin grows by one half per bit period
on average, so the lead of the best bin over the runner-up grows like the
square root of the count and sooner or later passes any fixed margin. The
ratio of the best bin to the mean of the others instead falls toward 1 as the
counts grow, so almost every false declaration happens in the first few
hundred epochs, and a longer ``SYNC_TIMEOUT`` adds next to none. Once the bins
saturate at 255 the ratio is 1 and no declaration can follow.

The figures below come from the model study of ``unit/sync`` (``make
test-long``, the ``+study`` line of ``dv/tests/units_long.txt``). It runs the
test's reference on 20,000 searches a case, and on 2,000 for noise because
those run to the longest time-out. They are for the reset values and ``L = 20``
with random data bits. A C/N0 is turned into a prompt sign error rate of
``Q(sqrt(2 C/N0 x 1 ms))``, without quantization losses.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Case
     - Declared
     - Wrong edge
     - Epochs to sync (mean, 99 %)
   * - Noise, ``SYNC_TIMEOUT`` 65,535
     - 0 of 2,000
     - (none)
     - (none)
   * - 30 dB-Hz (7.9 % sign errors), ``SYNC_TIMEOUT`` 2,000
     - 99.99 %
     - 0.025 %
     - 632, 974
   * - 35 dB-Hz (0.6 % sign errors), ``SYNC_TIMEOUT`` 2,000
     - 100 %
     - 0
     - 633, 946

At 30 dB-Hz we require that at least 99.9 % of searches declare bit sync
within 2,000 epochs (the reset ``SYNC_TIMEOUT``, 2 s of C/A) and that at most
0.1 % declare on a wrong edge. On noise no search may declare at the reset
values, whatever the time-out.
``unit/sync`` checks that each of its 32 channels at 30 dB-Hz declares within
the time-out at the true edge, and its noise runs (``+noise``, 32 channels a
seed, seeds 1 to 20 in ``dv/tests/units_long.txt``) check that no channel
declares at a ``SYNC_TIMEOUT`` of 65,535. A larger ``BIT_COUNT`` trades a
later declaration for fewer wrong edges.

Secondary-code sync
-------------------

The dump carries the secondary code of the selected stream (``sec_code`` and
its length ``K = sec_len``, the pilot code for P and the data code for DP) and
``sec_index``, the replica's secondary index of that stream in the epoch that
opens at the dump's boundary. The replica's index in the dump's own epoch is
therefore ``i(n) = sec_index - 1``, or ``K - 1`` when ``sec_index`` is 0.
With ``c[i]`` bit ``i`` of ``sec_code``, removing the replica's bit gives the
raw sign ``r(n) = s(n) XOR c[i(n)]``, which is the received secondary bit
times the data and carrier sign. For example, a channel started with
``init = 3`` on NH20 has ``sec_index = 4`` on its first dump, and ``i = 3``.

The unit shifts ``r(n)`` into a 128-bit register and counts the sync dumps
seen, saturating at 255. On every sync dump with at least ``K`` raw signs it
tests one hypothesis: that epoch ``n`` carried the last chip of the secondary
code. It compares the last ``K`` raw signs with the code:

.. code-block:: none

   D(n)   = number of k in [0, K) with r(n - k) != c[K - 1 - k]
   err(n) = min(D(n), K - D(n))
   hit(n) = err(n) <= SEC_ERRORS

Taking the minimum makes the test blind to the sign of the data bit and of
the carrier. Over any ``K`` consecutive sync dumps every code phase is tested
once, so a hardware compare of one ``K``-bit word per dump covers all phases.
The data bits of a data stream must start on code edges and last at least one
code period (true for L5 I5 with NH10, Galileo E5a and BeiDou D1 with NH20),
so the true phase sees one data bit over its window. Pilot streams have no
data.

Hits of one code phase come exactly ``K`` sync dumps apart. The unit follows
one phase at a time as a run, with a run count (5 bits) and the distance, the
number of sync dumps since the run's last hit (8 bits, saturating at 255).
With ``g`` the distance plus one, saturating at 255, every sync dump of a
secondary search before secondary sync and before a failure updates them as
follows:

* Run count 0. A hit sets the count to 1 and the distance to 0. Without a hit
  the distance becomes ``g``.
* Run count not 0 and ``g < K``. The dump tests another phase, so its hit is
  ignored. The count is kept and the distance becomes ``g``.
* Run count not 0 and ``g >= K``. The dump tests the run's own phase. A hit
  adds one to the count, saturating at 31, and sets the distance to 0.
  Without a hit the count becomes 0 and the distance ``g``.

Secondary sync is declared only on a dump whose hit is counted (a hit with run
count 0, or a hit at the run's own phase), when that hit leaves the run count
at or above

.. code-block:: none

   need(N) = SEC_HITS + X(N)
   X(N)    = floor(log2(floor(N / K)))

where ``N`` is the number of sync dumps of the search including this one, as
held by the 16-bit epoch counter of the failure rule (saturating at 65,535).
``floor(N / K)`` is the number of code periods seen. A hit needs ``N >= K``,
so ``X`` is never negative. ``X`` is the largest ``j`` with
``K * 2^j <= N``, and the unit counts it as the number of ``j`` from 1 to 15
with ``floor(N / 2^j) >= K``, which needs no divide. A dump without a hit, or
with an ignored one, never declares, even where ``need(N)`` is 0
(``SEC_HITS`` 0 and ``N < 2K``). The declaring dump's epoch carried code
index ``K - 1``, so the epoch after it starts the code. Codes shorter than
two bits never sync.

For example, NH10 at the reset values (``SEC_ERRORS`` 1, ``SEC_HITS`` 3) on
a clean signal: the run of the true phase has its first hit at ``N`` of 10 to
19 and its third at ``N`` of 30 to 39, where ``X`` is 1 and four are needed.
It declares on its fifth hit, at ``N`` of 50 to 59, where ``X`` is 2. After
100 code periods a declaration takes nine hits in a row.

The count needed rises with the number of code periods because of noise. A
window of noise is a hit with probability ``p``, which is 22/1024 for NH10
with ``SEC_ERRORS`` 1, so a run reaches ``h`` hits at a given dump with a
probability of about ``p^h``. With a fixed count the chance of a false
declaration grows in step with the time-out. Doubling the number of code
periods doubles the chances but adds one hit, which divides them by ``1/p``,
so the sum over all dumps converges whenever ``p < 1/2``. Almost every false
declaration then comes in the first few code periods, and a longer
``SYNC_TIMEOUT`` adds next to none. A hit at another phase is ignored while a
run is alive, so that a stray hit cannot cut short the run of the true phase.

``SEC_ERRORS`` is shared by every channel and sets ``p``, so it must suit the
shortest code in use. Firmware must keep ``2 SEC_ERRORS + 1`` below the length
of every secondary code searched, because at or above it every window is a
hit and the search declares on whichever phase it tries first (a two-chip code
at the reset value of 1, for example). At 30 dB-Hz in the followed component we require that at least 99.9 % of NH10
searches at the reset values declare secondary sync within 2,000 epochs (the
reset ``SYNC_TIMEOUT``) and that at most 0.1 % declare on a wrong phase. On
noise, the estimated chance that an NH10 search declares at the reset values
must stay below 10^-6, whatever the time-out.

The figures below come from the model study of ``unit/sync`` (``make
test-long``, the ``+secondary_study`` line of ``dv/tests/units_long.txt``).
It runs the test's reference with ``SEC_HITS`` 3 on 20,000 searches a case,
and on 2,000 for noise. Signs are made as for the bit-sync study, with a random
code phase and, on the data stream, a random data bit per code period.

.. list-table::
   :header-rows: 1
   :widths: 34 12 14 12 28

   * - Case
     - ``SEC_ERRORS``
     - Declared
     - Wrong phase
     - Epochs to sync (mean, 99 %)
   * - Noise, NH10, ``SYNC_TIMEOUT`` 65,535
     - 1
     - 0 of 2,000
     - (none)
     - (none)
   * - NH10 pilot, 30 dB-Hz
     - 1
     - 99.99 %
     - 0
     - 130, 614
   * - NH10 data, 30 dB-Hz
     - 1
     - 99.99 %
     - 0
     - 130, 631
   * - NH20 pilot, 30 dB-Hz
     - 1
     - 31.9 %
     - 0
     - 587, 1,936
   * - NH20 pilot, 30 dB-Hz
     - 3
     - 100 %
     - 0
     - 140, 404
   * - NH20 pilot, 35 dB-Hz
     - 1
     - 100 %
     - 0
     - 112, 205
   * - 25-chip code, 35 dB-Hz
     - 1
     - 100 %
     - 0
     - 142, 277

Noise declarations are too rare to count, so the study also sums the chance
that a run completes at each dump, taking windows as independent. This
estimate gives the chance that a search on noise declares:

.. list-table::
   :header-rows: 1
   :widths: 16 16 17 17 17 17

   * - Code
     - ``SEC_ERRORS``
     - Fixed count, 2,000
     - Fixed count, 65,535
     - Rising count, 2,000
     - Rising count, 65,535
   * - NH10
     - 1
     - 0.019
     - 0.47
     - 1.4e-7
     - 1.4e-7
   * - NH10
     - 2
     - 0.9
     - 1
     - 5.7e-4
     - 5.7e-4
   * - NH10
     - 3
     - 1
     - 1
     - 0.27
     - 0.31
   * - NH20
     - 1
     - 1.2e-10
     - 4.2e-9
     - below 1e-15
     - below 1e-15
   * - NH20
     - 3
     - 3.3e-5
     - 1.1e-3
     - 6.8e-12
     - 6.8e-12

For comparison, the fixed count declares on a run of ``SEC_HITS`` hits
at any time. On the design, ``unit/sync`` checks 16 NH10 channels at
30 dB-Hz in its reset-settings run, each of which must declare on the true
phase within the time-out. Its NH10 noise runs (``+noise +secondary``, 32
channels a seed at ``SYNC_TIMEOUT`` 65,535, seeds 1 to 20 in
``dv/tests/units_long.txt``) check that no channel declares. NH20 at
30 dB-Hz needs a ``SEC_ERRORS`` of 3, which is too loose for NH10 channels
searching at the same time. With ``p`` near 1/3 the sum converges slowly, and
about 0.3 of NH10 searches on noise would declare.

Failure
-------

Both kinds of search count their sync dumps in a 16-bit epoch counter,
saturating at 65,535. A dump that does not declare sync and brings the count
to ``SYNC_TIMEOUT`` or above declares a sync failure. After a failure the
channel's search stops until a start or a restart, and nothing is posted. A
``SYNC_TIMEOUT`` of 0 never fails. A dump that declares sync on the dump that
would time out declares sync. After bit or secondary sync the counter keeps
running but is no longer compared, so a channel that has declared sync never
fails, even while its post is still to land.

Alignment post
--------------

After sync, the unit keeps counting the position of each sync dump: ``p(n)``
for bit sync, and the code index ``q(n)`` for secondary sync (``q = K - 1``
on the declaring dump, then plus one modulo ``K``). It posts from the first
sync dump at or after the declaration whose epoch is two before an edge:

.. code-block:: none

   bit:        (p(n) + 2) mod L == E
   secondary:  (q(n) + 2) mod K == 0

Epoch ``n + 1`` is then the last epoch before the edge, and epoch ``n + 2``
starts a bit or the secondary code. The post is made from a sync dump only
(never from a dump marked last), and once per run unless it is lost. A post
that took effect leaves exactly one more sync dump (``n + 1``). When a second
sync dump after the post arrives, the entry was dropped (missed or of another
generation). The unit then posts again from the first sync dump that meets
the rule above, that second dump included. A post carries:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``target_block``
     - ``(boundary >> 4) + 128``, with ``boundary`` the dump's sample count
   * - ``generation``
     - the dump's generation
   * - ``align_version``
     - the channel's alignment version in the dump side's word
   * - ``align.valid``
     - 1
   * - ``align.sec_valid``
     - 1 for secondary alignment, 0 for bit alignment
   * - ``align.sec_index``
     - 0

The same ``csl_align_t`` goes to the loop unit with that dump in
``sync_loop_info.align``. It is all zero on every other entry.

Tracking side
-------------

The pending update file keeps one alignment entry and valid flop per channel
beside the loop update, with the same rules: a start or an abort clears it, a
later post replaces an earlier one, an entry whose generation differs from the
channel's at its slot is discarded, and an entry of the right generation still
pending after its target block is discarded and sets
``ERR_STATUS.UPDATE_MISSED``.

Both sides keep a one-bit alignment version per channel. A start clears it,
and a commit that names ``ST_INTERVAL`` or ``ST_SYNC`` flips it, on the
tracking side in the slot where the commit is applied and on the dump side at
that commit's apply marker. Because the marker lies in the queue between the
dumps before and after the apply, a post carries the version that the tracking
side had when the post's dump closed. The pending update file keeps its copy
in a flop beside each entry's valid flop.

An entry whose alignment version differs from the channel's at its slot is
discarded there, without effect and without the error bit. The version in
that slot is the one after any commit applied there. We need this because a
commit of ``ST_INTERVAL`` or ``ST_SYNC`` can be applied between the dump that
posted and the target block. Without the check the entry would land after the
commit and align the channel on the old edge, and the restarted search would
get no sync dumps, so it would never declare or fail. Other commits leave the
version alone, so a firmware loop that commits the carrier frequency at every
boundary does not cost the channel its alignment.

One bit is enough. A commit is applied only in the block after an interval
boundary, and every epoch of a channel with ``align`` bit or secondary lasts
at least 2,064 samples, so at most one commit is applied between a dump and
its target block. The epoch bound is a field rule of starts and commits in the
interface specification. It takes the code period at the highest rate that
the loop unit's code rate clamp (``doc/loop.rst``) allows, so a loop cannot
raise the rate past it.

In the channel's slot of the target block ``T`` the entry is merged into the
context if the channel is running or stopping (otherwise it is dropped). It
sets the channel's align-pending flag and, with ``sec_valid``, a restart of
both secondary codes at ``sec_index``. Nothing changes in the
samples of block ``T`` itself. The effect comes at the channel's first prompt
epoch after block ``T``, which is the end of epoch ``n + 1``, because ``16 T``
lies 2,033 to 2,048 samples after that epoch began and every epoch lasts at
least 2,064 samples, so it ends in block ``T + 1`` or later. An epoch of
2,050 samples could end two samples into block ``T``, and the alignment would
then act one epoch late. The field rule refuses such a setup:

* The 1-epoch interval closes there as usual, and its dump still has
  ``aligned`` clear.
* The channel becomes aligned. The interval that opens at that epoch counts
  ``interval_epochs`` epochs, and so does every later one, so each starts on
  a bit or secondary-code edge when ``interval_epochs`` divides the bit or
  code length or is a multiple of it.
* With ``sec_valid``, the secondary index of both the pilot and the data code
  is ``sec_index`` in that epoch, instead of the stepped value, and steps
  from there. Both codes restart at the same epoch, so they must start
  together in the signal, as the codes of L5, E5a and B2a do. The search
  finds only the phase of the code it follows, so with ``USE_DATA`` set and
  a pilot code longer than the data code (NH20 against NH10 on L5) the pilot
  index would be right in only part of the searches. The post's index is
  0, at the start of the followed code's period, which is also the start of
  the other code's period when the other code's length divides the followed
  one. A start or commit with ``align`` secondary is therefore refused with
  ``BAD_FIELD`` unless the followed code has a secondary length and the other
  code's length, when not 0, divides it. L5, E5a and B2a are searched on the
  pilot.

The interval rule is therefore: a running channel whose ``align`` is not code
and which is not aligned closes every interval after one epoch; otherwise an
interval closes when its epoch count reaches ``interval_epochs``. Every sample
still enters exactly one integration per channel, since only the closing
epoch moves.

A start clears the aligned and align-pending flags and the secondary restart.
A commit that names ``ST_INTERVAL`` or ``ST_SYNC`` (alone or with other
fields) clears the aligned and align-pending flags when it is applied, so the
channel returns to 1-epoch intervals from the next epoch. The same commit
restarts the dump side's search through its apply marker, and the dumps after
the marker are sync dumps again. The restarted search therefore runs to bit
or secondary sync and a new post, or to a failure at ``SYNC_TIMEOUT``.

The dump carries the fields below for the dump side. They are filled from the
setup and context of the slot that closes the interval:

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Width
     - Meaning
   * - ``align``
     - 2
     - The setup's ``align``
   * - ``aligned``
     - 1
     - The interval ran aligned (it holds ``interval_epochs`` epochs)
   * - ``sec_code``
     - 128
     - Secondary code of the selected stream
   * - ``sec_len``
     - 8
     - Its length ``K``
   * - ``sec_index``
     - 7
     - The replica's secondary index of that stream in the epoch that opens at
       the boundary

Status and events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``csl_sync_info_t`` field
     - Meaning
   * - ``bit_sync``
     - Bit sync declared in this run, from the declaring dump on (status flag
       bit 8)
   * - ``sec_sync``
     - Secondary sync declared in this run, from the declaring dump on (bit 9)
   * - ``sync_fail``
     - Sync failure declared in this run, from the declaring dump on (bit 10)
   * - ``sync_event``
     - This dump declared bit sync, secondary sync or a failure
   * - ``align``
     - The alignment posted from this dump, or 0

The three flags are given on every dump of a valid channel with a matching
generation, including dumps that are not sync dumps. ``sync_host_event``
pulses for one cycle for each dump with ``sync_event`` set, and the host sets
``IRQ_STATUS.SYNC_EVENT`` from it. The counters of ``SYNC_COUNT`` count the
same declarations.

Registers
---------

The global settings (``SYNC_BIT``, ``SYNC_SEC``, ``SYNC_TIMEOUT``,
``SYNC_COUNT``) and the fields of ``ST_SYNC`` are in the interface
specification. The decision stage reads them, so an entry that is inside the
unit when a write lands may see either value, and the settings are best
changed while no channel searches. The reset values suit C/A down to 30 dB-Hz,
and their 16 counts take about 32 data bits (0.64 s with random data).

Pipeline and throughput
-----------------------

An entry is taken from the queue when no entry of the same channel is in the
pipeline, the SRAM is not being written in that cycle, and the output buffer
has room. The SRAM read, the bin and register update, the ranking of the bins
with the lead test, the count of mismatches and the decision take six cycles,
after which the word is written back and the post is made. The target block
of a post is added in stages 2 and 3, in two halves, to keep that add off the
path into the post register. Entries then wait in an eight-entry buffer for
the loop unit, which holds the dump from the cycle it is taken. Because the
write-back takes the SRAM's one port, the unit takes at most one entry that
writes every two cycles. In ``unit/sync`` (``make test UNITS=sync``) the
largest burst held 130 entries and the longest took 249 cycles, with the loop
side ready in 90 % of the cycles, against a budget of 208 cycles per
dump. Every post is therefore made long before its target block as long as
the loop unit takes entries within its own budget.

Synthesized alone at the slow corner (``make synth SYNTH_TOPS=csl_sync``), the
unit has 18,764 cells, 4,661 registers and 7,078 um2 of area, and meets the
2,604 ps clock with 266 ps to spare by the layout estimate (530 ps by static
timing of the netlist). Its latest path ends in the head register of the dump
buffer.
