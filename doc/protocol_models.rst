Protocol models
===============

Link replay model
-----------------

``dv/protocol/link_replay.m`` models the link's sequence numbers,
acknowledgements, go-back-N replay, replay-request timeout and credit returns
between two identical link ends. Each end has a transmitter with a next
sequence number, a replay buffer, a replay pointer and transmit credits for
one channel, and a receiver with an expected number, the error wait, a pending
replay request, a receive buffer and the credits it owes. Each direction has a
PHY lane that may corrupt any flit, and a corrupted flit is dropped by the CRC
check. Packets and credit returns travel in sequenced flits. Idle flits carry
the acknowledgement, the replay request and the next new sequence number.
The rules follow the Link sections of the interface specification together
with the corrected rules below.

The model checks that every packet is delivered exactly once and in order,
that the receiver never takes an old flit as a new one (each flit carries its
place in the sent stream as a checker field, so the accepted stream must be a
prefix of the sent stream), that credits are conserved at every step and
restored at quiescence, that the transmitter never frees an entry the peer has
not taken and never resends an entry it no longer holds, and that from every
state there is a path on which every packet is delivered and every credit
returns. Fields that mean nothing in a state (freed replay entries, the body
of an idle flit, an empty lane slot) are undefined.

========================  =====  ==========================================
parameter                 model  design
========================  =====  ==========================================
sequence numbers          4      256
replay buffer             3      192
PHY lane                  1      up to 48 cycles of flits
packets each way          2      unbounded
receive buffer            2      64 to 256
credit return per flit    1      15
flit errors in a run      2      unbounded
========================  =====  ==========================================

The 4 to 3 ratio of sequence numbers to replay entries is the ratio of 256 to
192. Go-back-N is safe when the modulus exceeds the window, because every
flit a receiver can still see lies within one window of its expected number,
and 4 is the smallest modulus a window of 3 allows. With 3 sequence numbers
the model fails at once (an acknowledgement of a full window frees nothing
or everything), which shows that the check is sensitive to the modulus.

The run explores about 1.6 million states, liveness included, in about 90
seconds on two threads. The model leaves out the following:

* INIT bring-up and the reset of one end, so sequence numbers always start
  from zero on a link that is up.
* More than one flit on a PHY lane. Several flits are still in flight
  around the loop (one per lane, plus the replay buffers), but a deeper lane
  with two errors did not finish within five minutes.
* A third flit error. Two errors cover an error in each direction within one
  round trip, an error during a replay and a lost replay request.
* Cycle timing. The replay-request timeout fires nondeterministically, but
  only after the previous request has left the lane, because 256 cycles
  exceed the 112-cycle round trip.
* The other four channels and the slots of a flit. One channel is enough to
  check credit conservation.

Two constants reproduce known failures when set to false. With
``LINK_FIELDS_FROM_DROPPED`` false, acknowledgements and replay requests are
taken only from in-order flits, and errors in both directions within one
round trip leave both ends waiting forever. With ``REQUEST_TIMEOUT`` false, a
lost replay request is never repeated. Both traces are kept as test cases in
``dv/tests/cases/link_replay_errors_both_ways.txt`` and
``dv/tests/cases/link_replay_lost_request.txt``.

Rules the model settled
~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves the following open, and the model checks the rules
given here, which are also what the link transmitter and receiver do.

An acknowledgement can free entries that a running replay has not yet resent.
For example, a corrupted idle flit makes A ask for a replay from 0, A then
takes B's flit 0 in order, and A's next flit acknowledges it. B starts the
replay from 0 on the request and frees entry 0 on the acknowledgement. The
replay must still go on from its pointer, and it resends the freed entries
from the buffer RAM, which the receiver drops as duplicates. This is safe
because no new flit is written while a replay runs. The trace is kept in
``dv/tests/cases/link_replay_ack_during_replay.txt``.

A replay request frees the entries before ``REPLAY_SEQ`` even when it names
the next new number. Such a request neither starts nor stops a replay.

A bad flit that arrives while the receiver is already waiting sends no new
replay request. Only the timeout repeats it, 256 cycles after the last
request was sent. A request that is owed but not yet sent is cancelled when
the wait ends.

The ``SEQ`` of an idle flit is the next new sequence number, also during a
replay. An idle flit that ends a wait therefore shows that the sender had
nothing outstanding beyond what the receiver holds.
