Framer
------

svk_framer takes the decoded bits of every carrier, finds the sync bytes,
removes the 180 degree ambiguity, descrambles and deinterleaves, and sends the
204 bytes of each codeword to the RS decoder. Every carrier has its own sync
state, scrambler and deinterleaver, and the carriers share one pipeline. The
framing that the unit inverts is given in the framing chapter.

1. Configuration
~~~~~~~~~~~~~~~~

The unit reads three fields of the carrier's active parameter set, as the
table lists.

.. list-table:: Parameters read
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - framer_hits
     - 1 to 15, 0 acts as 1
     - Sync hits in a row, the first detection included, that give lock
   * - framer_misses
     - 1 to 15, 0 acts as 1
     - Misses in a row that lose lock
   * - framer_map_timeout
     - 0 to 65,535, 0 disables
     - Bits out of confirmed lock, in units of 1,632 bits, after which the
       map flip request is raised

2. Bit input
~~~~~~~~~~~~

Each item on ``viterbi_framer`` carries one decoded bit of one carrier, in
stream order. The unit keeps the last eight bits of each carrier as received
(the window, oldest bit as MSB) and a polarity flag per carrier, cleared at
restart. Every classification and every delivered byte XORs the whole window
with one polarity flag, that of the carrier in LOCK or that of the candidate
or standby being checked, so a flag that changes within the last eight bits
never leaves a window of mixed polarity. The carrier's flag changes only at
its sync positions in LOCK and at the bits that give lock or a takeover
(sections 3 to 5). ``viterbi_framer_ready`` is low only while the byte queue inside the
unit is full, which happens when
``framer_rs_ready`` has been low for some time. Items of a disabled carrier
and items whose epoch differs from the carrier's current epoch are accepted
and discarded.

3. Sync search and flywheel
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search works on the window read through the polarity flag that applies
(section 2). A carrier is in HUNT or LOCK. It starts in
HUNT after reset and after every restart.

In HUNT every bit is a possible sync position, and all of them are tested side
by side. A bit at which the window equals 0x47 or 0xB8 starts a candidate with
one hit. The candidate's sync position is then every 1,632nd bit after that
bit, and the window at each of its sync positions is classified by the table
below. Every candidate keeps its own hit count, polarity flag (copied from the
carrier's flag when it starts) and group phase, and sees the window through
its own flag. A hit or a slip adds one to the candidate's hit count, which
never exceeds framer_hits, and a miss ends the candidate. A candidate whose
count is framer_hits after a hit or a slip reaches framer_hits at that bit. When the count reaches framer_hits in HUNT, the
carrier enters LOCK at that bit with the candidate's polarity flag, group
phase and re-resolution state. The other candidates stay, and the search goes
on until the lock is confirmed (section 3.1). With framer_hits = 1 the first
sync byte gives lock.

A bit that is the sync position of a candidate, of the standby (section
3.1) or of the carrier in LOCK never starts a candidate, because its window
is then a hit or a slip of that position or matches neither sync value. A carrier holds at most 33 candidates. A new candidate
that would be the 34th is dropped, and ``framer_regs_hunt_overflow[c]``
pulses. A candidate at its sync position leaves before the bit's own
candidate is considered, so a candidate that survives its check is never
dropped. With random payload a carrier sees 1,632/128, about 13, candidates
per 1,632 bits, and more than 33 start within 1,632 bits with a probability
below 1e-6.

.. list-table:: Classification of the window at a sync position
   :header-rows: 1

   * - Group phase known
     - Window
     - Result
   * - no
     - 0x47 or 0xB8
     - hit
   * - no
     - other
     - miss
   * - yes
     - expected value (0xB8 at group slot 0, 0x47 at slots 1 to 7)
     - hit
   * - yes
     - complement of the expected value
     - slip
   * - yes
     - other
     - miss

In LOCK the sync position is every 1,632nd bit after the bit that gave lock.
A hit or a slip clears the miss count and a miss adds one to it. When the
count reaches framer_misses the carrier returns to HUNT with the candidates
that it holds, none after a confirmed lock, and ``framer_regs_sync_loss[c]``
pulses. ``framer_regs_lock[c]`` is high in LOCK.

A lock is confirmed when the carrier scores a hit or a slip at two sync
positions in a row in LOCK. A miss before that starts the pair again. The
lock of a true candidate is therefore confirmed at its sync byte H + 2
(section 9), and a false lock on random payload is confirmed with a
probability of about framer_misses x 128^-2 (2e-4 for framer_misses = 3).
Confirmation ends the search of section 3.1 and clears the map flip count
(section 8). In every other respect a lock that is not yet confirmed behaves
as a confirmed one.

3.1 Search before confirmation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

From the bit that gives lock until the lock is confirmed, the search goes on
beside the flywheel. Candidates start and are checked at their sync positions
exactly as in HUNT. A carrier in LOCK can also hold one standby, a second
locked position kept in case the flywheel is false. The standby is not
counted among the 33 candidates. The flywheel is proven once it has scored at
one of its own sync positions after the bit that gave it lock, and it stays
proven until the carrier leaves LOCK or a takeover replaces it.

In LOCK a candidate reaches framer_hits only at a hit or a slip at one of its
sync positions. With framer_hits = 1 a candidate that starts beside a lock
therefore waits, with its count at 1, until its second sync byte. The table
gives what a candidate does when it reaches framer_hits in LOCK.

.. list-table:: Candidate at framer_hits in LOCK
   :header-rows: 1

   * - Flywheel
     - Standby held
     - Result
   * - not proven
     - either
     - The candidate takes the lock over and gives lock at that bit as in
       HUNT. The displaced flywheel becomes the standby if it has reached no
       sync position since its lock bit and the carrier holds no standby, or
       holds one that has not yet scored at one of its own sync positions,
       which it replaces. Otherwise the displaced flywheel is dropped
   * - proven
     - no
     - The candidate becomes the standby
   * - proven
     - yes
     - The candidate stays a candidate with its count at framer_hits

The standby is checked at its own sync positions as a candidate is, and its
first miss ends it. It counts its scores in a row as the flywheel does. When
the flywheel misses at a sync position while a standby is held, and the
flywheel is not proven or the miss would reach framer_misses, the standby
takes the lock over at that bit and the miss is not counted. The carrier then
stays in LOCK with the sync position, polarity flag, group phase,
re-resolution state and scores in a row of the standby, its miss count
cleared and its delivery stopped, and the displaced flywheel is dropped. The
new flywheel is proven if the standby has scored at one of its own sync
positions. At every takeover ``framer_regs_lock[c]`` stays high and
``framer_regs_sync_loss[c]`` does not pulse.

Confirmation, by the flywheel or at a takeover by a standby that has scored
at two sync positions in a row, drops every candidate and the standby in the
bit that confirms, and the search stops until the carrier returns to HUNT. A
burst carrier runs no search and holds no standby (burst mode chapter).

A false lock on random payload misses at its first sync position with a
probability of 127/128 and is then not proven, so the true candidate takes it
over at the bit at which it reaches framer_hits, which is the bit at which it
would lock in HUNT. A proven lock is taken over only by a standby, and only
when the lock misses, so a single errored sync byte does not hand a true lock
to a false candidate before the lock would be lost. A false candidate that
reaches framer_hits after a true lock and before its first sync position
takes the lock over, and the true lock then waits as the standby and takes it
back at the false lock's first miss with its own scores, so its confirmation
is not delayed.

4. Polarity and group phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Polarity and group phase belong to a candidate from its first sync byte on,
and in LOCK to the carrier, which takes them from the candidate or standby
that gave it lock.
They are found again for every candidate. Two
consecutive sync positions that are both hits with the same value can only
hold the majority value of a group, so they fix the polarity. If that value is
0xB8 the polarity flag is inverted at the second of them. Once the polarity is
known, the first sync position whose window is 0xB8 is taken as group slot 0,
and the slot then advances by one per sync position, modulo 8. The group
phase is confirmed when it comes back to group slot 0 with a hit, eight sync
positions after the group start at the earliest. A slip at any sync position
before that drops the group phase, which is then searched again with the
polarity flag that the slip leaves, and any delivery started at it is
abandoned. The supposed group start was then a majority sync read through an
inversion, or the stream inverted within the first group. A whole group is
needed because a second inversion can turn the sync position after a false
group start into a hit. A wrong phase confirmed there would show two slips in
every group and never lose lock. Delivery abandoned in this way has delivered
nothing, because the deinterleaver needs 11 periods to fill (section 6).

A slip means that the stream inverted. The polarity flag is inverted at that
sync position. ``framer_regs_polarity_slip[c]`` pulses for a slip of the
carrier at its own sync position in LOCK with no re-resolution pending
(section 5), and never for a slip of a candidate or the standby. Bits between the
inversion and its detection are delivered inverted.

5. Re-resolution
~~~~~~~~~~~~~~~~

A bit with ``resolution_change`` set, called a mark below, follows a change of
map in the resolver. The resolver cannot tell whether the change inverted the
decoded stream, so the polarity is open until a sync byte shows it. In LOCK a
mark makes a re-resolution pending for the carrier and for the standby. In
HUNT, and in LOCK before confirmation, it makes one pending for every
candidate that started before the marked bit, and a later candidate starts
with none. The polarity flags are left as they are, and
delivery continues with the carrier's flag. A mark does nothing to a candidate
that an unannounced inversion would not do, because a slip is not counted in
HUNT, but it covers a candidate that gives lock before its settling sync.

A pending re-resolution is settled at the first sync position, from the
marked bit on, at which the group phase is known and the window is the
expected value or its complement. The classification of section 3 applies
unchanged, and the table gives the effect of each result.

.. list-table:: Sync position with a re-resolution pending and the group phase known
   :header-rows: 1

   * - Window
     - Result
     - Effect
   * - expected value
     - hit
     - polarity kept, re-resolution settled
   * - complement of the expected value
     - slip
     - polarity flag inverted and the sync byte delivered complemented, as
       for any slip, but ``framer_regs_polarity_slip[c]`` does not pulse.
       Re-resolution settled
   * - other
     - miss
     - miss counted as in section 3, re-resolution still pending

The following cases follow from the rule.

* A mark on one of the eight bits of a sync byte, the sync position
  included, leaves bits of both polarities in the window if the polarity
  changed. The window then matches neither value and is a miss, and the next
  sync position settles the mark. If the polarity did not change, the window
  is a hit and settles it.
* Any number of marks before the settling sync position count as one, and
  one slip at most is left uncounted.
* Sync positions without a known group phase do not settle a mark, and the
  polarity and group search of section 4 runs on them as usual. A group start
  found after an inversion is abandoned at its first slip as in section 4,
  and that slip settles the mark without being counted.
* A slip at a sync position after the settling one, with no new mark, is
  counted.
* The pending state of the carrier is cleared when the carrier enters HUNT
  and at restart. Candidates keep their own when the carrier enters HUNT, and
  a candidate or the standby carries its own into LOCK.

The bytes between the change of polarity and the settling sync position are
delivered with the old polarity, so they are inverted if the stream inverted,
and a mixed sync byte is delivered as received. The deinterleaver spreads
them over the codewords that were in transmission at the time, and the RS
decoder corrects them or flags the codewords as uncorrectable. This is
accepted, because the bits decoded around a carrier slip are in error anyway.

6. Descrambling and deinterleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Delivery starts at the first sync position in LOCK that is group slot 0 and
stops at sync loss, at a takeover by the standby and at restart. A takeover
by a candidate gives lock at the candidate's sync position, so delivery
starts there if that position is group slot 0. From the start, every byte of the carrier
(eight bits from the sync position on) is descrambled as the framing chapter
describes, with the scrambler loaded at each group slot 0 and sync bytes left
in clear, and is deinterleaved with branch j delaying by 17 (11 - j) branch
periods. Sync positions are branch 0.

The deinterleaver restarts empty at each delivery start. The 2,244 bytes
that leave it during the first 11 codeword periods contain cells that were
never written, so those codewords are not delivered. If delivery starts at
the sync byte of transmitted codeword n, the first codeword delivered is
codeword n, at the end of its 11th period after the start, and the transmitted
codewords n + 1, n + 2 and so on follow with no gap. A sync loss can cut a
codeword short. The RS decoder discards such a codeword when the next byte
with ``first`` set arrives.

7. Output
~~~~~~~~~

Each item on ``framer_rs`` carries one byte of a deinterleaved codeword in
order, with ``first`` set on byte 0. Byte 0 is the sync byte as received after
polarity correction (0x47, or 0xB8 for the first packet of a group). A sync
byte that was classified as a slip is delivered complemented, so it shows the
expected value. A sync byte that was a miss is delivered as received.

8. Map flip request
~~~~~~~~~~~~~~~~~~~

While the carrier is out of confirmed lock, that is in HUNT and in LOCK
before the lock is confirmed (section 3), the unit counts its accepted bits.
Each time the count reaches framer_map_timeout x 1,632,
``framer_resolver_flip[c]`` pulses and the count starts again from zero. A
score is a hit or a slip of a candidate or of the standby at its sync
position, or of the carrier at its sync position in LOCK. The pulse is held back while the
carrier has scored within the last 1,632 bits, the current bit included, and
it comes at the first bit at which that is no longer true. The count stays at
zero while the pulse is held back. A candidate on the right map therefore
holds the request off from its second sync byte until its lock is confirmed,
whatever framer_hits is. The count, the held pulse and the record of the last
score are cleared when the lock is confirmed and at restart. A
framer_map_timeout of 0 disables the request. The request is raised at every
code rate.

A lock that is lost before it is confirmed leaves the count running, so false
locks do not postpone the request. This matters at framer_hits of 2, where a
false candidate locks about once in ten periods. Because the search goes on
during such a lock (section 3.1), the true sync bytes under the new map start
and score a candidate as they would in HUNT, and a false lock does not let
the count run out before that candidate holds the request off. A START refuses lower values
wherever the request is needed (register chapter, section 5). On random payload a false candidate scores
in about one period in ten and rarely twice in a row, so on the wrong map the
pulse comes framer_map_timeout x 1,632 bits after the one before and is
seldom held back for more than one period. Restarting the count at every
score instead would let false candidates postpone the request without limit
when framer_map_timeout is large.

The resolver acts on the request only where hypotheses tie: QPSK and OQPSK
at rate 5/6, and 8PSK at rates 2/3, 5/6 and 7/8, where it steps through a tie
group of two or four symmetries (resolver chapter, section 8). Decoded bits
that left the resolver before the pulse still reach the unit under the old
map. The Viterbi decoder holds at most 1,506 steps of a carrier, each one
decoded bit: 1,024 in its input buffer, 224 in the trellis array and behind
the last traceback, 256 in the two release banks and 2 in its output queue
(Viterbi decoder chapter, sections 4 and 5). Fewer than 14 more lie in the
resolver output register, the decoder input stage and the input register of
this unit while the pulse takes two clocks to reach the resolver. The
latency D from the pulse to the first bit under the new map is therefore at
most 1,520 decoded bits at every modulation and rate with ties. The next 97
bits can still be in error, because the traceback of the decoder spans both
maps (resolver chapter, section 6).

A candidate on the new map holds the next request off from its second sync
byte, which ends at most D + 97 + 2 x 1,632 + 7 = 4,888 bits after the
pulse. The pulse period must reach that bit, so framer_map_timeout must be at
least 3 wherever the request is needed, and a START refuses a lower value
there (register chapter, section 5). Because the pulse period is a whole
number of periods, the first sync byte of a member falls at the same offset
from the pulse at every visit, and a period of 2 can miss the same member
every time. The first sync byte under the new map ends at most
D + 97 + 1,639 = 3,256 bits after the pulse, so lock on the new member comes
at most 3,256 + (H - 1) x 1,632 bits after it. That is within the H + 1
periods that the flip bound F of the resolver chapter (section 8.2) allows
after the last flip. The reset
value of 4 periods moves a carrier off the wrong member of a pair within
about 6,500 bits, and through a group of four within about 19,600 bits.

9. Time to lock and to the first codeword
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bounds below count bits of one carrier at the input of the unit. They
start at bit p0, the last bit of a sync byte that arrives while the carrier is
in HUNT or in LOCK before confirmation, provided that every later sync byte
of the carrier arrives without error and no candidate of the carrier is
dropped. H is framer_hits (0 acts as 1). Lock means the flywheel on the sync
position of p0, which ``framer_regs_lock[c]`` does not tell from a false lock.

.. list-table:: Bounds from bit p0
   :header-rows: 1

   * - Event
     - Bit, at the latest
   * - Lock
     - p0 + (H - 1) x 1,632
   * - Lock confirmed (section 3)
     - p0 + (H + 1) x 1,632
   * - Delivery start S (section 6)
     - p0 + max(H + 6, 9) x 1,632
   * - Last byte of the first delivered codeword completed at the input
     - S + 19,576
   * - The same, from p0
     - p0 + max(H + 6, 9) x 1,632 + 19,576 (34,264 bits for H = 3)
   * - The same, from lock
     - lock + max(7, 10 - H) x 1,632 + 19,576 (31,000 bits for H = 3)

The candidate started at p0 reaches H hits exactly at the bit of the first
row. Lock can come earlier only on a false candidate, which needs H - 1
random hits in a row. With random payload that happens with a probability
of about 13 x 128^-(H - 1) per period (8e-4 for H = 3). The search goes on
beside such a lock (section 3.1), and the true candidate takes it over at the
bit of the first row unless the false lock has scored at its own sync
position, about once in 128. It then becomes the standby and takes the lock
over at the false lock's next miss. A false candidate that takes over a true
lock before its first sync position hands it back in the same way (section
3.1). In both cases a delivery that would have started at group slot 0 before
the handover starts at the next group slot 0, eight periods later, and lock
and confirmation keep their bounds. Delivery waits for the
candidate's polarity, which takes at most three sync positions, and then for
the next group slot 0. The group phase is used from that sync position on,
before it is confirmed, so the confirmation of section 4 does not delay
delivery. The worst case is p0 at group slot 7. The last byte of
a codeword travels on branch 11 and leaves 2,447 bytes after the sync byte
that starts its delivery. The byte then takes the pipeline latency of the
unit, which with ``framer_rs_ready`` high is a few clocks plus two clocks for
every byte queued ahead of it.

With the map timeout enabled, the bounds also need the map to stay put, which
is the case from the second sync byte of the true candidate on (section 8).
A flip between p0 and that byte makes the search start again under the
other map.

At H = 1 a random match of the window locks the carrier in HUNT at once, so
on random payload the carrier is nearly always in a false lock when p0
arrives. The candidate that starts at p0 beside that lock reaches framer_hits
only at its second sync byte (section 3.1), and lock then comes at
p0 + 1,632, one period after the first row, with confirmation and delivery
one period later as well. The flip bound F counts H - 1 periods from the
first true sync byte to lock, so at a rate with ties a START refuses a
framer_hits below 2 (register chapter, section 5).

A carrier of Rb decoded bits per second receives one bit every Fs / Rb
clocks, which converts the bounds to clocks. The table gives them for H = 3.

.. list-table:: Bounds in clocks for H = 3
   :header-rows: 1

   * - Carrier
     - Clocks per bit
     - Lock after p0
     - First codeword after p0
     - First codeword after lock
   * - QPSK, 20 Msym/s, rate 1/2
     - 16.67
     - 54,400
     - 571,067
     - 516,667
   * - BPSK, 30 Msym/s, rate 1/2
     - 22.22
     - 72,533
     - 761,422
     - 688,889

10. Events
~~~~~~~~~~

Events pulse for one clock, two clocks after the clock in which the unit
accepts the bit that causes them, or later if that bit completes a byte while
the byte queue is full. At most one carrier has an event in a clock.

.. list-table:: Events
   :header-rows: 1

   * - Output
     - Cause
   * - ``framer_regs_sync_loss[c]``
     - LOCK left after framer_misses misses in a row
   * - ``framer_regs_polarity_slip[c]``
     - Slip of the carrier at its sync position in LOCK with no
       re-resolution pending
   * - ``framer_resolver_flip[c]``
     - Map timeout reached out of confirmed lock
   * - ``framer_regs_hunt_overflow[c]``
     - Candidate dropped because the carrier already holds 33

11. Restart
~~~~~~~~~~~

A reset clears every carrier as a restart does and empties the queues. A
restart of carrier c returns its search to HUNT, drops its candidates and
standby, clears
its polarity flag, pending re-resolution, counters and map timeout count, and
stops its delivery. Items of c that
carry an earlier epoch are discarded wherever they are, except the bytes
already in the two-entry output buffer, which leave under the handshake and
are discarded by the RS decoder. ``framer_regs_idle[c]`` is driven from a flop
and reports the clock before. It is low in the clock after any clock in which
such an item is held or a bit of an earlier epoch of c is presented on
``viterbi_framer_item``. From the clock after the one with ``regs_restart[c]``
on, a high ``framer_regs_idle[c]`` therefore means that the unit holds nothing
of an earlier epoch of c in that same clock.

12. Unit tests
~~~~~~~~~~~~~~

The unit tests replay bit streams from the transmitter of the framing chapter
on up to 14 carriers in random order, with random gaps at the input and random
back-pressure with long stalls at the output. A Python model written from
this chapter gives the expected codewords, events, lock bits and first
delivered codewords. The table gives the tests and their results.

.. list-table:: Unit tests
   :header-rows: 1

   * - Target
     - Cases
     - Result
   * - ``make test-framer_sync``
     - Re-resolutions that invert or keep the polarity, on and off sync bytes;
       identical packets, inverted, with an unannounced slip; three sync bytes
       lost; noise with the map timeout and two restarts; inversions before
       the group phase is known and while a candidate counts 12 hits; an
       inverting re-resolution while the true candidate hunts, which its
       first slip after lock settles; two inversions within the first group
       after a first sync at group slot 7, which place a false group start
       that the next sync seems to confirm; a map timeout of two periods
       with the first sync byte just after a period boundary; two 8PSK
       carriers at rates 7/8 and 2/3 that hunt through at least three flip
       periods of noise before their stream
     - every delivered codeword bit-exact, event counts as the model gives,
       including the flip requests of the 8PSK carriers
   * - ``make test-framer_flip``
     - Payload as decoded on the wrong member of a tie, with framer_hits of
       0 and 1, framer_misses of 1 and 3 and framer_map_timeout of 3 and 4,
       for at least 12 flip periods, the same at framer_hits of 2 and 3, and
       two carriers at framer_map_timeout of 3 whose stream turns to the
       right map D + 97 bits after their second flip request, with the first
       sync byte at the latest bit of section 8
     - every flip request within two bits of the model's bit, every interval
       between requests equal to framer_map_timeout x 1,632 bits plus the
       hold that the model gives, false locks and losses as the model gives,
       and lock before a third request and bit-exact codewords on the
       turning carriers
   * - ``make test-framer_reset``
     - Two carriers delivering when the unit is reset, a bit presented in the
       first clock after the reset
     - both deliver again, bit-exact
   * - ``make test-framer_bounds``
     - Random payload after a random lead, framer_hits of 1, 2, 3, 8 and 15,
       first sync byte at group slots 0, 1, 3, 5, 6 and 7, both polarities, and
       a lead with 204 bytes of 0x47 that overflows the candidate queue
     - lock at the model's bit, within one bit of pipeline, first delivered
       codeword the model's, with 34,264 bits from p0 at H = 3 and slot 7
       (the bound), overflow count equal to the model's (171)
   * - ``make test-framer_false_lock``
     - Chosen payload bytes and written windows after a flip request: a
       false lock less than a period before the true candidate reaches
       framer_hits (2 and 3), a false candidate that takes a true lock over
       before its first sync position and hands it back (2 and 3), a proven
       true lock with one errored sync byte beside a false standby (misses 1,
       2 and 3), a candidate held at framer_hits 15 that becomes the standby
       at its next hit, candidates kept at a loss, a takeover 7 bits
       before the true candidate's sync position on an inverted stream, a
       true candidate at framer_hits 1 that starts beside a false lock, a
       true lock taken over before its first sync position while the
       fresh false lock that it displaced is the standby, and a true standby
       that scores twice beside a proven false lock and confirms at the
       takeover on the miss that reaches framer_misses 3
     - flip requests and lock rises within two bits of the model's bits,
       losses and events as the model gives, first delivered codeword the
       model's at its bit, then bit-exact codewords

Before it writes the stimulus of ``framer_bounds``, the model runs its own
search on clean streams for every framer_hits from 1 to 15, every first group
slot and both polarities. Lock comes exactly at the bit of the first row of
the bounds table, and the largest delivery start equals the stated bound.

Before it writes the stimulus of ``framer_false_lock``, the model checks that
each case does what it is placed for, and that a search which stops at lock
gives other flips, locks, losses or delivery in every case except the
handback at framer_hits 2. For the takeover 7 bits before a sync position it
also checks that a window kept through the carrier's flag changes the result.
At framer_hits 1 the true candidate must take the false lock over at its
second sync byte and keep it, with confirmation two periods later. In the
last case three false locks A, B and C and the true lock T are placed within
one period. B takes A over, T takes B over and C takes T over before the
first sync position of T or A, and T must take the lock back at the first
miss of C with confirmation at its sync byte H + 2.

Before it writes the stimulus of ``framer_sync``, the model runs its own search
with two unannounced inversions in the first 11 periods after the first sync
byte, for every first group slot and every pair of periods (66 pairs,
framer_hits = 3). Its last delivery start is at a true group slot 0 in every
case.
