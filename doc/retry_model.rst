Retry protocol models
=====================

The retry protocol is checked in two Murphi models under ``dv/murphi``, explored exhaustively by rumur. ``cd_retry.m`` is the link protocol between two ends over a lossy channel, one rule per protocol event. ``cd_rtx_pipe.m`` is the cd_rtx transmit pipeline, one rule firing per ``lclk`` cycle. ``make model`` runs ``dv/murphi/run.sh``, which builds every model (rumur, then ``cc -O2 -mcx16 -lpthread``), runs each configuration with two threads and a five-minute limit, and fails on a missing tool, a build error, a violated property, a deadlock or a run that does not finish.

Link protocol model
-------------------

Each end has a transmitter and a receiver, and each direction has a channel that holds up to two flits in order. A flit in the channel can be delivered, delivered with a CRC error, or lost. The receiver sees a flit sent at the wrong width as a CRC error.

A flit carries its kind (data, control, or control with NAK), the cumulative ACK, the cumulative credit count, the starved flag, the width it was sent at and whether an idle run precedes it. A data flit also carries its sequence number and, for the width LM, a flag. Message data is abstracted to the flit's place in the sender's stream. Only the checks read it, and the receiver works from the sequence number alone, so a wrong acceptance after a wrap is caught.

The model follows the specification's rules:

* Sequence numbers count modulo 8 from 6, so every run wraps. The window is 2 and the replay buffer is freed only by a cumulative ACK.
* The receiver accepts only the expected sequence number. A duplicate is dropped and makes an ACK owed. A CRC error or a gap sends a NAK carrying the cumulative ACK, unless one was sent since the last idle run (rule M-1 below), and a CRC error also drops framing until an idle run. While framing is lost the receiver still applies the ACK and NAK of a good control flit at its width (rule M-5) and drops everything else. An empty channel can stand for an idle run, and every replay and the flit after a width LM carry one.
* A NAK or a replay timeout rewinds the transmitter to the oldest open flit. The timer is longer than the round trip, so it expires only when the transmitter's own channel is empty. With ``TIMER_AFTER_LOSS`` set it may also expire only after a flit was lost or a control flit garbled somewhere on the link, so a link that garbles nothing but data flits must recover through NAKs alone.
* There is one credit class. The receiver holds one message, its consumer frees it at any time, and credits count modulo 4 from 3, so the counter wraps. The starved flag rides in every header, a starved flag makes a header owed and a NAK makes an answer owed, and a starved sender with an empty replay buffer sends a control flit at any time (the poll period).
* A NAK goes first. A control flit without a NAK goes only when no data flit is ready, and any flit settles an owed ACK, credit update or answer, because each header carries all three. The width LM goes ahead of messages.
* A message that arrives after reset is first being packed, and it becomes ready for a data flit at any later time. While it is being packed, fits the credits and the window has room, an owed header or starved answer waits for its data flit, and a control flit goes for it only when the hold runs out. The hold has a bound in cycles, which the model has no way to express, so it may run out at any time. The answer to a NAK is not held. Runs in which every message is queued at reset have nothing being packed, and they set ``FILL_HOLD`` false, which also folds the NAK answer back into the owed header.
* A transmitter enters STANDBY only with an empty replay buffer, nothing queued and nothing owed, and wakes on work to send, which covers a received NAK, a duplicate and newly owed ACKs or credits. SYNC is not modelled and is no wake cause.
* Each transmitter may narrow once. It sends the LM at the old width and later flits at the new width, and a replay takes the width from the flit's place in sequence order. The receiver switches when it accepts the LM.

The invariants are that the receiver accepts exactly the flit the sender placed next in its stream (exactly once and in order), that no replay entry is freed before the receiver has accepted it, that the receiver is never ahead of the sender, that the window holds, that no transmitter is in STANDBY with flits in its replay buffer, and that the sender's use never exceeds the credits granted. A receiver that gets a message beyond its grant fails an assertion. The liveness property is that from every reachable state a state can be reached in which every message has been sent and acknowledged both ways. A state with no enabled rule other than that final state is a deadlock.

A run with credits and width change and late message arrivals together did not finish in five minutes, so the model runs in four configurations.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 12

   * - Configuration
     - Contents
     - States
     - Time (s)
   * - ``retry_credit``
     - credits on, two messages each way, both queued at reset, no width change
     - 2,672,430
     - 83
   * - ``retry_standby``
     - credits on, one message each way that arrives at any time and is packed at any later time, also in STANDBY
     - 1,658,940
     - 61
   * - ``retry_width``
     - both directions narrow once at any time, one message each way, credits never run out
     - 5,575,123
     - 165
   * - ``retry_nak_cross``
     - as ``retry_credit``, with the replay timer only after a lost flit or garbled control flit
     - 2,678,857
     - 108

The times are wall-clock times of one ``make model`` run with two threads on a shared eight-core machine, including the liveness pass. The same run also checks two rules as first written, each of which must fail: ``retry_width`` with the NAK rule of M-1 fails liveness (4,397,591 states, 167 s), and ``retry_nak_cross`` with control flits dropped while discarding deadlocks (M-5, 8,859 states, under a second). All seven runs passed, and the whole run took 768 s. A later ``make model`` on the tree with the NAK rearm change passed all seven runs again, with ``retry_width`` at the same 5,575,123 states in 237 s. With the hold for a packed message, ``retry_credit`` (115 s), ``retry_width`` (229 s), ``retry_nak_cross`` (166 s) and the two expected failures kept their state counts, and ``retry_standby`` grew as the table shows. ``retry_width_one_nak`` ran out of its five minutes once on a machine with a load average near 29 and then found its violation again in 179 s when run on its own.

What this model leaves out:

* A retrain as its own event. Its effect on the link layer (every flit in flight lost, then a full replay and fresh framing) is already reachable through losses, timeouts and idle runs. The eight-error and eight-timeout counters are not modelled, so the liveness property asks for progress without any retrain. Retrain resetting the width and the training epoch of the width LM are not modelled.
* Credits together with width change, more than one class, the reclaim request and the credit-release LM.
* Lane wake, SYNC, the coalescing timers (the model sends an owed header at any time) and the framing of beats within a flit, which the pipeline model covers.

Transmit pipeline model
-----------------------

This model follows ``cd_rtx_tx`` register by register. The flit sequencer picks a NAK, a replay flit, a new flit from cd_pck or a control flit at a flit boundary, in that order, and issues its beats into stage 1, then stage 2 and the output stage, all advancing only when ``lan_rtx_ready`` is high. It contains the sequence state (next sequence number and last ACK), the replay pointer with its clamp to the oldest open flit, the idle-beat counter in front of a replay, the owed NAK, the source hole from cd_pck with its squash and replay, and the replay buffer as a read-before-write RAM addressed by sequence number and beat. Each cycle takes its inputs freely: ``lan_rtx_ready``, ``pck_rtx_valid``, a received header with an ACK, a NAK with its ACK, or a replay timeout, a NAK or control flit owed by the local receiver, and a CRC error on the wire. ACKs are limited to what the far receiver has accepted, so an ACK and a NAK can arrive in the same cycle as a new flit is written.

A far receiver model takes the wire beats, builds flits and accepts the expected sequence number. The checks are:

* a replay buffer row is never overwritten while it holds an open flit;
* every data flit issued follows the previous one or goes back to the oldest open flit, skipping only acknowledged flits, and a replay starts at the oldest open flit;
* on the wire, every beat of a flit comes from the same flit and is in place, and every data flit that neither follows the previous one nor goes out for the first time is preceded by the idle run, so a replay that an ACK makes skip forward needs one too;
* the far receiver accepts under each sequence number exactly the flit that was numbered with it;
* the checker's flit identities, counted modulo 16, agree with the sequence numbers, which shows that no sequence number is reused inside the window;
* no deadlock, and a bounded drain: once the link turns calm (cd_lan always ready, cd_pck only finishing its flit, no errors, every accepted flit acknowledged at once, a timeout only when no flit or replay is under way) every open flit is delivered and acknowledged and the pipeline is empty within 40 cycles.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 12

   * - Configuration
     - Sizes
     - States
     - Time (s)
   * - ``rtx_pipe``
     - sequence modulo 8, window and replay buffer 4 flits, 2 beats per flit, idle run of 2 beats, stalls and source holes on
     - 1,264,342
     - 188

The RTL has four beats per flit and a six-beat idle run. The model uses two beats and a two-beat run, because neither length changes the order of events. The drain bound of 40 cycles holds at these sizes only and was not minimised. Link loss, link initialisation, STANDBY, the header fields other than the sequence number, the CRC values and the receive side of cd_rtx are left out.

Checks of the checks
--------------------

To show that the properties can fail, a few faults were put into copies of the models by hand and run once. In ``rtx_pipe``, a window test of ``<=`` instead of ``<`` gives "replay entry overwritten before its ACK", a replay pointer without its clamp gives "data flit out of order", and a replay that does not wait for the idle run gives "replay without its idle run", each within two seconds. The same message comes after 16 cycles when an ACK makes a replay skip forward without a new idle run, as cd_rtx first did. In ``retry_credit``, removing the starved sender's poll gives a deadlock in which both senders wait for a credit update that was lost, which is the design review's DR-3 case. The window fault went unnoticed at first, because the rule that holds ``pck_rtx_valid`` low when it cannot matter repeated the design's window test. That rule now leaves free every input that the design could use.

Findings and rules decided
--------------------------

Each rule in this table belongs in the Retry section of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 48 30 16

   * - ID
     - Counterexample or question
     - Rule
     - Test
   * - M-1
     - ``retry_width`` with the NAK rearmed only by the expected flit, as first written, fails liveness. In the 40-step trace end A narrows, B accepts the LM, and the flits carrying B's ACK of it are lost. A times out and replays from the LM at the old width, B sees a CRC error and sends its one NAK, which does not arrive either. From then on every replay reaches B garbled, B has spent its NAK and owes no ACK, and A times out for ever. Only a retrain ends it. A 28-step trace shows the same with both directions narrowing at once, where every flit both ways is garbled.
     - An idle run also rearms the NAK, so a receiver sends at most one NAK per idle run. In cd_rtx a run of four idle beats outside every framed window clears the NAK-sent flag, and since every replay starts with six idle beats, every replay can draw one NAK.
     - ``width_lm_ack_lost``, ``width_cross_ack_lost``, ``nak_spent_replay_garbled``
   * - M-2
     - Where does the idle run go when a NAK control flit leaves between a replay trigger and the replay? This was decided while writing the link model, not found by a run.
     - The idle run goes directly in front of the first replayed flit, and a flit sent in between restarts the count. ``cd_rtx_tx`` already restarts its idle-beat counter on every flit beat, and ``rtx_pipe`` checks the idle run in front of every step back on the wire.
     - ``nak_in_replay_gap``
   * - M-3
     - With the NAK rule of M-1, control flits sent at the width of the next flit in sequence order (the old width during a replay) pass. Sending them at the newest width was tried as well and also passes, so it is not needed.
     - A control flit goes at the current wire width.
     - covered by M-1 tests
   * - M-4
     - ``rtx_pipe`` first flagged an ACK that arrives while the first replayed flit is in the pipeline. The replay pointer is clamped to the oldest open flit, so the next data flit skips the acknowledged ones. We first let the skip go without an idle run. The top-level lane monitor then counted it as a replay without its idle run (``retry_fer`` seed 4 at a flit error rate of 1e-2), because the far side cannot tell a skip from a replay start, and the pipeline check now asks for the idle run too.
     - An ACK during a replay moves the replay past the flits it covers. When flits are left to replay, the next one follows a new idle run, and when none are left new flits follow at once.
     - ``replay_cut_by_ack``, ``retry_fer``
   * - M-5
     - ``retry_nak_cross`` with control flits dropped while framing is lost deadlocks in 10 steps. Each end sends one data flit, both are garbled, each end sends a NAK, and each NAK reaches a receiver that is discarding after its own error. After the idle runs nothing is owed and nothing is open to NAK, so only the replay timer could restart either side.
     - A receiver that is discarding still applies the ACK, credits and NAK of a control flit with good CRC fields. Data flits stay dropped.
     - ``cd_rtx.loop_errors``, ``nak_cross``
   * - M-6
     - Can a starved answer wait for a data flit without losing the poll's repair of a lost credit update? The hold was added to ``retry_standby`` as a message that is being packed, and the run passes with 1,658,940 states against 1,019,362 without it.
     - The answer to a starved flag rides in the next flit. A control flit goes for it only when no data flit is on its way or the 32-cycle hold has run out, and the answer to a NAK goes at once.
     - ``cd_rtx.loop_clean``, ``source_stall``, ``credit_update_lost``

The directed tests named here are described in ``dv/tests/cases/model_cases.txt``.

Run on the 1.1 tree
-------------------

We ran ``make model`` once on the 1.1 tree, with two threads per configuration on five cores shared with other builds (load average up to 26). The whole run took 23.5 minutes, and no verifier used more than 291 MB. Four of the seven runs passed, and three ran past the 300-second limit, which counts as a fail.

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 10

   * - Configuration
     - Result
     - States
     - Time (s)
   * - ``retry_credit``
     - pass
     - 2,672,430
     - 75
   * - ``retry_standby``
     - pass
     - 1,658,940
     - 60
   * - ``retry_width``
     - fail (time limit)
     - 5.57 million searched, liveness pass unfinished
     - 300
   * - ``retry_width_one_nak``
     - fail (time limit)
     - 4.39 million searched, liveness pass unfinished
     - 301
   * - ``retry_nak_cross``
     - pass
     - 2,678,857
     - 299
   * - ``retry_nak_cross_dropped``
     - pass (deadlock found)
     - 5,668
     - 0
   * - ``rtx_pipe``
     - fail (time limit)
     - state search unfinished
     - 300

The three passing runs that the first table lists kept their state counts. The FEC option does not touch the retry rules that the models describe. ``retry_width`` had searched its whole state space (the earlier runs give 5,575,123) in about 240 s and was stopped in the liveness pass, and ``retry_width_one_nak`` was stopped in the liveness pass too, before the livelock that it must find. ``rtx_pipe`` was stopped in its state search. None of the three had reported a violated property. They are still fails, because a run that does not finish proves nothing. ``retry_nak_cross`` passed with one second to spare, so on a machine this busy it is as likely to fail.

We then ran the three verifiers that had timed out again, with the same 300-second limit, two at a time and at a load average near 11. These runs used the verifiers that the ``make model`` run had built, so they are not a ``make model`` run of their own, and the fails above stand. ``rtx_pipe`` passed with 1,264,342 states in 248 s, ``retry_width`` passed with 5,575,123 states in 293 s, and ``retry_width_one_nak`` found its expected liveness violation after 4,397,591 states in 146 s. All three state counts equal those of the earlier runs. ``retry_width`` finished with only 7 s to spare, so it needs a quiet machine or a larger ``MODEL_TIMEOUT``.

Running the models
------------------

``bash dv/murphi/run.sh [output folder]`` runs every configuration and prints one line per configuration and a closing ``N passed, N failed`` line. The output folder defaults to ``build/model``, where each configuration leaves its generated C, its verifier and its log. The constants at the top of each model set its sizes, and ``run.sh`` overrides them by name for each configuration. ``MODEL_TIMEOUT`` (300 s) and ``MODEL_THREADS`` (2) can be set in the environment.
