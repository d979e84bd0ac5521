Protocol models
===============

The selective-repeat protocol, the transmit-store pipeline and incremental-redundancy HARQ are
model-checked with rumur at the smallest sizes at which requests collide. ``make model`` builds and
runs all three (outside CI). Each
model is a few hundred lines in ``model/``. A model that ran past five minutes was cut down, and the
lists below say what each leaves out.

Message model
-------------

``model/bnh_arq.m`` has one class from the initiator A to the responder B, sequence numbers modulo 8,
a window of 3, a receive capacity of 2 blocks, five client items of one block each and two fragment
slots per burst. Every exchange is atomic: A plans and sends a burst, the channel loses it whole or
ends it at a failed fragment header or fails a payload CRC, and B answers with its ACK, which the
channel may lose. Lifetime expiry may strike an unsent item at the queue head or any sent fragment.
SETUP may lose its section (B then stays silent) or its answer, and either end may declare link-down
at any time.

It checks that nothing is delivered twice or out of order, that an item is passed over only when the
sender dropped it (expiry or link-down) or the receiver flushed it, that the window and the receive
capacity hold and credit is never overstated, and (liveness) that from every reachable state every
item can still end delivered, dropped or flushed. It runs twice: with link-downs, and without them,
so that recovery by retransmission alone is checked.

Left out: several classes and their independent delivery, frames that span fragments (break flag and
resynchronisation), timers and the exchange's timing, burst_max, adaptation, and messages that outlive
their exchange.

Found and settled:

- A lost SKIP was never sent again, because only fragments still holding data were queued for
  retransmission. A SKIP-pending seq that an ACK shows missing is queued again and goes out as a SKIP.
- Without the rule that every sent seq from base up to next_seq that the ACK does not show resolved is
  missing (including seqs at or beyond end), the liveness check fails: fragments lost at the end of a
  burst are never resent.

Pipeline model
--------------

``model/bnh_txbuf_pipe.m`` steps the transmit store cycle by cycle with a window of 4, sequence
numbers modulo 8, a scan of two seqs a cycle, a retransmission queue and a free queue of four, a free
walk of one fragment a cycle, and the planner's two stages (read the queue head and its descriptor,
then take). New fragments may be sent in any planning cycle. The peer may receive or lose each
fragment sent, and an ACK of the peer's state may arrive at any cycle between bursts, restarting the
scan.

It checks that no fragment is freed before the peer holds it or twice, that the planner never takes
a fragment that is freed or being freed and never the same one twice in a burst, that a seq is in
the queue at most once, that no seq map entry is reused while live, and (liveness) that every
fragment can still be resolved and freed.

Left out: expiry and SKIP (in the message model), link-down, the data path and the chain splice.

Found and settled:

- The planner could read a candidate in the cycle in which a newer ACK's scan marked it resolved,
  so the free walk would recycle its blocks while its payload was being fetched. The planner reads
  retransmission candidates only once the scan of the latest accepted ACK is complete, and checks
  the descriptor again at the take.
- The scan of an ACK covers seqs from the oldest unresolved one up to the next_seq of the moment the
  ACK was accepted. A fragment first sent during the scan is not judged by that ACK.
- The queued flag (DR-01) and a freeing flag, set when a seq enters the free queue, keep a seq from
  being queued or freed twice when a newer ACK restarts the scan.

Each rule was checked by removing it in a copy of the model, which then fails.

HARQ model
----------

``model/bnh_harq.m`` adds incremental-redundancy HARQ to the message model. It keeps its class, its
sequence numbers modulo 8, its window of 3, its receive capacity of 2 blocks and its two fragment
slots per burst, and gives each burst two codewords. Slot 0 lies over both and slot 1 over codeword
1, so one codeword can sit under two held fragments and one fragment can lie over two codewords.

Each exchange is still atomic. In a burst from A the decoder may fail either codeword, each IR entry
that A owes may be lost on its own, a fragment header may cut the rest, and the whole burst may go
unheard. B answers with its ACK section and its request section, and A may miss the header, the
ACK section or the request section. The replay runs at its own pace between exchanges. A combined
codeword decodes or fails again (a free choice), and a recovered one may queue a patch write into
any held payload over it. That write reaches the reorder store at any later step, because the
receive stream has priority on the write port. The CRC verdict after the replay is a free choice
too.

Burst numbers appear only as whether B heard A's last burst, which is the one comparison the rules
make. A request names the last burst B heard, so A serves it exactly when that is its own last
burst, and an IR entry names the burst it answers, so B combines it exactly when that burst's kept
codewords are the ones waiting.

We run the model at three sizes.

.. list-table::
   :header-rows: 1

   * - Items
     - Link-downs
     - Held entries
     - Kept-store banks
     - Reaches
   * - 3
     - no
     - 2
     - 2
     - two held fragments over one codeword, the replay of one burst while the next burst's
       failures are kept, both banks in use
   * - 2
     - yes
     - 2
     - 2
     - a link-down or restart while a patch write waits
   * - 3
     - no
     - 1
     - 1
     - a full held queue, and failures not kept while the replay still holds the bank

Besides the checks of the message model (nothing delivered twice or out of order, nothing passed
over that the sender still holds, window, receive capacity and credit) it checks that:

- a patch write lands only in blocks that its held fragment still owns,
- delivery never reads a payload whose patch write has not landed,
- a held record always owns a held slot, which is unresolved unless a SKIP resolved it,
- an IR entry is combined at most once,
- (liveness) every item can still end delivered, dropped or flushed, and every held fragment can
  still be resolved.

Each run also names the collisions it must reach as covers, and a cover that is not reached fails
the run. They are a lost request that names held seqs, a request that A does not serve because it
names an older burst, a lost burst carrying an IR section, a single lost IR entry, a replay still
running when the next burst arrives, a codeword that fails again, a fragment released with one
codeword recovered and another failed, a CRC failure after the replay, a recovery, a release at the
end of a burst, a copy of a held seq dropped, a SKIP of a held seq, a verdict and a skipped seq each
waiting for a patch write, and every bank in use. A cover that a run's sizes cannot reach carries
the size it needs at the end of its line, and ``make model`` drops it from the other runs.

``make model`` printed the following, each run on two threads.

.. list-table::
   :header-rows: 1

   * - Items, link-downs, held entries, banks
     - States
     - Rules fired
     - Seconds
   * - 3, no, 2, 2
     - 640,165
     - 8,367,546
     - 127
   * - 2, yes, 2, 2
     - 265,544
     - 3,635,180
     - 41
   * - 3, no, 1, 1
     - 56,711
     - 604,984
     - 7

The liveness check is weak in the run with link-downs, because a link-down can always flush what is
stuck. The two runs without link-downs carry it.

Where the protocol leaves a choice, the model takes the following.

- The request lists every held seq that is still unresolved, whichever burst it was held from. A
  seq that a SKIP resolved is left out.
- A request that passed its CRC is served and its list used even when the ACK section beside it
  failed. A request that failed gives an empty list and no IR section.
- At the scan of an accepted ACK, a missing seq that the same burst's request lists as held is not
  queued, unless its lifetime has passed or it is SKIP-pending. It then goes as a SKIP. A seq
  queued before a request listed it is still sent, and B drops it as a duplicate.
- The first burst heard after N with a decoded header ends the wait for N's IR section. Its
  entries for N are combined, every kept codeword of N without one fails at its end, and the held
  fragments whose codewords have all failed are released there, before the ACK section that
  answers it is built.
- A kept codeword that no held fragment lies over is not asked for, and a bank that holds no held
  fragment at the end of its burst is free again.
- A held fragment recovered after a SKIP resolved its seq is discarded.

Found and settled:

- With the verdict given as soon as the last codeword under a held fragment is done, the verdict
  could overtake the fragment's own patch write. A release then freed blocks that the late write
  reached, and a deliver let delivery read the payload before it was patched. A held fragment's
  verdict, of any kind, now waits until its last patch write has been written, which extends the
  rule already given for a SKIP to every verdict.

The rule above and the protocol's own rules that the model relies on were each checked by removing
them in a copy of the model. A verdict that does not wait for the patch write fails as described.
A SKIP that frees a held slot at once, a link-down that keeps pending patch writes, and a bank taken
while its replay runs each let a patch write land in blocks no held fragment owns. A copy of a held seq accepted as new
overwrites its slot, and a burst end that does not fail the codewords still waiting leaves held
fragments unresolved for ever (liveness). Releasing a held fragment as soon as one codeword under
it fails, before the others are replayed, passed, because a patch write is only queued for a held
record that still exists.

Left out: several classes, more than two codewords a burst, the data itself (the replay's outcome
and the CRC verdict are free choices, and a trailer correction is not modelled), suspect codewords
(treated as failed, which is how the protocol treats them under a fragment that failed its CRC),
the replay's request order (codewords are replayed in any order), timing (the ACK section's budget
and the replay rate), FEC modes and mode changes, frames that span fragments, a peer-held list kept
between scans, and the per-block credit of longer fragments.
