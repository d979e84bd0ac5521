Protocol models
===============

The selective-repeat protocol and the transmit-store pipeline are model-checked with rumur at the
smallest sizes at which requests collide. ``make model`` builds and runs both (outside CI). Each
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
