Ambiguity and node-sync resolver
--------------------------------

svk_resolver turns each carrier's soft symbols into a serial stream of soft
code bits for the Viterbi decoder. It finds the map of (I, Q) to code bits and
the puncturing phase, or for 8PSK the symmetry of the constellation and
the phase, by counting hard-decision syndrome weights for every
hypothesis over a window of code bits, locks on the lightest one, and watches
the weight of the hypothesis in use to detect cycle slips. Switches are
counted as slips only in resolver lock, which needs a window received under
carrier lock, so the turning constellation of a carrier loop in pull-in never
counts as a slip, apart from the flips of section 8.2.
The 180 degree ambiguity of BPSK, QPSK and OQPSK is left to the framer.
Hypotheses that give equal syndromes on every stream (the rate 5/6 pairs and
the 8PSK tie groups) are told apart by the framer's flip request. The unit
holds one context per carrier and processes symbols of all carriers
interleaved.

1. Configuration
~~~~~~~~~~~~~~~~

The unit reads the fields below from the carrier's active parameter set.

.. list-table:: Fields read
   :header-rows: 1

   * - Field
     - Meaning
     - Range
   * - modulation
     - BPSK (one code bit per symbol), QPSK or OQPSK (two), 8PSK (three)
     - 0 to 3
   * - code_rate
     - puncturing period L = 2, 3, 4, 6, 8 code bits for 1/2, 2/3, 3/4, 5/6, 7/8
     - 0 to 4
   * - resolver_window_log2
     - window of 2^w code bits; values below 3 act as 3
     - 3 to 15
   * - resolver_threshold
     - weight above which a hypothesis is not valid, in syndrome ones per 256 code bits
     - 0 to 255
   * - resolver_margin
     - lead that a better hypothesis needs before a locked carrier switches, same unit
     - 0 to 255
   * - resolver_timeout
     - symbols without lock before a timeout event (section 9); 0 disables the timeout
     - 0 to 65535
   * - carrier_lock_timeout
     - only tested for 0, the carrier lock timer disabled (section 9)
     - 0 to 65535

2. Code bits
~~~~~~~~~~~~

Code bits are counted per carrier from n = 0 at the carrier's restart. A BPSK
symbol gives one code bit, a QPSK or OQPSK symbol gives two, the first
before the second, and an 8PSK symbol gives three (c0, c1, c2 in that order). Every symbol that the unit accepts with the current epoch
counts, whether the carrier is locked or not. The hard decision of a soft value
v is 1 when v is negative. Inverting a soft value means v becomes -v - 1
(bitwise complement), which negates the level (v + 1/2).

Each symbol carries the carrier lock of carrier recovery in its
``carrier_lock`` field, taken after the symbol's own update of the lock
detector. Every code bit of a symbol carries that flag, and the rules below
read the carrier lock of a code bit from it alone. A carrier's decisions,
events and code bits therefore depend only on its own symbols, whatever the
other carriers send and however long its symbols wait in the queue.

The four maps take a QPSK or OQPSK symbol (I, Q) to its code bits (first,
second) as the table shows. Map 1 undoes a rotation of the received
constellation by +90 degrees. Each map also covers its own 180 degree
rotation, which inverts both code bits.

.. list-table:: Maps
   :header-rows: 1

   * - Map
     - Name
     - Code bits (first, second)
   * - 0
     - identity
     - (I, Q)
   * - 1
     - rotate 90
     - (Q, -I)
   * - 2
     - swap
     - (Q, I)
   * - 3
     - swap then rotate 90
     - (I, -Q)

A BPSK carrier uses map 0 alone and takes its code bit from I. The BPSK Costas
error (Q sgn I) has stable points at 0 and 180 degrees only, so BPSK has no 90
degree ambiguity, and the remaining 180 degrees are left to the framer as for
the other modulations. Carrier recovery sends soft_q = 0 for BPSK, and the
unit ignores soft_q for a BPSK carrier. Maps 1 to 3 are never searched or
held for BPSK, and its hypotheses are the phases of map 0.

The phase p of a hypothesis is a code bit offset in 0 to L - 1, and code bit n
has position (n + p) mod L in the serial puncturing order of the framing. BPSK
and OQPSK search every phase (2, 3, 4, 6, 8 phases). An OQPSK carrier locked
at plus or minus 90 degrees pairs the Q bit of one symbol with the I bit of the
next, so it needs the odd phases. QPSK searches the even phases only when L is
even, which gives 1, 3, 2, 3, 4 phases for rates 1/2 to 7/8. The hypothesis
number is map x 8 + p, and it is reported in that form.

An 8PSK carrier searches every phase (2, 3, 4, 6, 8) of each of the sixteen
symmetries of section 2.1, so it has up to 128 hypotheses at rate 7/8. Its
map field holds the symmetry number, and the hypothesis number is again
map x 8 + p (0 to 127).

2.1 8PSK symmetries
^^^^^^^^^^^^^^^^^^^

Three consecutive code bits c0, c1, c2 of the punctured serial stream form
the label 4 c0 + 2 c1 + c2, and point k at angle (2k + 1) pi/8 carries the
label k XOR (k >> 1). Code bit n is c0 of its symbol when n mod 3 = 0, so the
symbols of a carrier start at its restart. Carrier recovery sends two triples
of soft values per 8PSK symbol, T0 in soft_values slots 0 to 2 and T45 in
slots 3 to 5, each ordered (s0, s1, s2) as the max-log values of c0, c1, c2,
positive for a 0. T0 is taken from the derotated symbol y and T45 from y
turned by -45 degrees.

Symmetry s = 8 j + m (j = 0 or 1, m = 0 to 7) undoes a received symbol that
is the transmitted one, conjugated when j is 1, then rotated by m x 45
degrees. A 90 degree rotation of a symbol takes
its triple (s0, s1, s2) to (s1, -s0, -s2), and conjugation takes it to
(-s0, s1, s2). Symmetry s therefore reads the triple T0 for even m and T45 for
odd m, turns it back by floor(m / 2) quarter turns and conjugates it again
when j is 1. The table gives the result, the soft values (u0, u1, u2) taken as
the code bits c0, c1, c2 of the symbol. Negation is the inversion of section 2.

.. list-table:: 8PSK symmetries, t = T0 for even m and T45 for odd m
   :header-rows: 1

   * - m
     - Rotation undone (degrees)
     - (u0, u1, u2) for j = 0
     - (u0, u1, u2) for j = 1
   * - 0, 1
     - 0, 45
     - (t0, t1, t2)
     - (-t0, t1, t2)
   * - 2, 3
     - 90, 135
     - (-t1, t0, -t2)
     - (t1, t0, -t2)
   * - 4, 5
     - 180, 225
     - (-t0, -t1, t2)
     - (t0, -t1, t2)
   * - 6, 7
     - 270, 315
     - (t1, -t0, -t2)
     - (-t1, -t0, -t2)

The hard bits of a hypothesis are the hard decisions of u0, u1 and u2. No
symmetry is a pure inversion of all three code bits, so unlike the other
modulations an 8PSK stream reaches the framer in its true polarity once the
right symmetry is held. The unit ignores slots 3 to 5 for BPSK, QPSK and
OQPSK.

3. Check equations
~~~~~~~~~~~~~~~~~~

Each punctured code has one parity check per puncturing period. Under
hypothesis (m, p) the syndrome bit is formed at every code bit n whose
position (n + p) mod L equals 1, as the XOR of the hard bits of the mapped
stream at n - i for every tap i of the rate. The taps below are the shortest
checks that every codeword satisfies. Every check has even weight, so a
180 degree rotation of BPSK, QPSK or OQPSK leaves every syndrome unchanged.
For 8PSK a 180 degree rotation inverts c0 and c1 only, and it changes the
syndromes except where section 8 lists it as a tie.

.. list-table:: Check taps (i = code bits before the current one)
   :header-rows: 1

   * - Rate
     - Span
     - Taps
   * - 1/2
     - 14
     - 0 1 2 4 5 6 7 11 12 13
   * - 2/3
     - 20
     - 0 1 2 5 7 8 10 12 16 17 18 19
   * - 3/4
     - 26
     - 0 1 2 3 4 7 9 12 13 15 16 18 20 21 22 23 24 25
   * - 5/6
     - 38
     - 0 1 2 3 4 5 6 14 15 16 17 18 19 20 23 26 27 28 30 32 34 35 36 37
   * - 7/8
     - 50
     - 0 1 2 3 4 5 6 13 15 16 18 20 21 22 23 24 28 29 30 31 35 37 39 40 41 42
       43 45 46 47 48 49

A syndrome bit counts only for n of 49 or more, when the 50-bit history holds
code bits of the current epoch.

4. Window weights
~~~~~~~~~~~~~~~~~

The window is 2^w code bits long and slides by its whole length: window k
covers code bits k x 2^w to (k + 1) x 2^w - 1. The weight C(m, p) of a
hypothesis in a window is the number of syndrome ones formed at code bits
inside it. All hypotheses are weighed over the same code bits. Counts are
exact (15 bits, no saturation).

Weights are compared with the 8-bit fields through the scaling below, where
T is resolver_threshold and M is resolver_margin.

* A hypothesis is valid when C x 256 <= T x 2^w.
* The best hypothesis is the candidate with the lowest C. Ties go to the lower
  hypothesis number.
* The best one leads the current one when C_current > C_best and
  (C_current - C_best) x 256 > M x 2^w.

A window is steady when every code bit of the window and the code bit of its
decision carry carrier lock. The weights of window k are evaluated at code bit
(k + 1) x 2^w + L - 1, for k of 0 or more. The rules below apply at that bit,
in order.

.. list-table:: Window decision
   :header-rows: 1

   * - State
     - Condition
     - Action
   * - unlocked
     - best valid
     - lock on the best hypothesis
   * - locked
     - current hypothesis valid and best leads current
     - switch to the best hypothesis
   * - locked
     - current hypothesis not valid and best valid
     - switch to the best hypothesis
   * - locked
     - neither valid, the decision before was not a hold-over
     - hold-over, keep the current hypothesis and keep sending
   * - locked
     - neither valid, the decision before was a hold-over
     - unlock
   * - any
     - otherwise
     - no change

A decision takes effect from the code bit after the one at which it is made.
After a restart the carrier is unlocked with hypothesis 0. The resolver locks
and re-resolves whether or not carrier recovery is locked, so decoding never
waits for the lock detector.

A locked carrier sends every code bit (section 7). A hold-over keeps it
sending through one window in which no hypothesis is valid, which is what a
90 degree step in mid-window can leave, so a step never stops the code bits.
Only a second such window in a row unlocks the carrier.

At rate 5/6 a QPSK or OQPSK map ties with the other map of its pair (section
8). A switch of a locked carrier there takes, of the best map and the other
map of its pair, the one that swaps I and Q exactly when the current map does
(maps 2 and 3 swap, maps 0 and 1 do not), at the best phase. A phase step
turns the constellation but never mirrors it. The first lock after a restart
or after an unlock takes the lower map.

An 8PSK carrier at a rate with ties (section 8) applies a similar rule. A
switch of a locked carrier takes a member of the best hypothesis's tie group
at the best phase. It keeps the conjugation bit j of the current symmetry
where the group has a member with that j. Where two members 180 degrees apart
are then left, it takes the one whose rotation m exceeds the current one by
-1, 0, 1 or 2 (modulo 8). A phase step rotates the constellation and
never conjugates it, so the rule follows every step of -45 to +90 degrees. A
step of -90 degrees lands 180 degrees away where 180 degrees is a tie, and
the flips of section 8 recover it. The first lock after a restart or after an
unlock takes the lowest member of the group.

A wrong hypothesis weighs about 128 / L per 256 code bits, only 16 at rate
7/8, and one hard-decision error adds several ones under the right one, so the
threshold and the window depend on the rate. The settings below keep the
right hypothesis well below the threshold and every wrong one well above it at
the operating point, QPSK at Es/N0 12 dB (a code-bit noise deviation of 0.25
of the signal amplitude), and hold with no false slip at a deviation of 0.3.
The RESOLVER register resets to 0, which selects the setting of the
programmed rate from the table below (register chapter, section 5), so a
carrier started with its reset RESOLVER receives the setting of its rate. The
header gives each setting as one RESOLVER register value (for example
``SVK_RESOLVER_RATE_2_3_VALUE``).

.. list-table:: Settings per rate
   :header-rows: 1

   * - Rate
     - resolver_window_log2
     - resolver_threshold
     - resolver_margin
     - resolver_timeout
     - RESOLVER value
   * - 1/2
     - 8
     - 32
     - 8
     - 4,096
     - 0x00200808
   * - 2/3
     - 9
     - 20
     - 6
     - 4,096
     - 0x00140609
   * - 3/4
     - 10
     - 16
     - 4
     - 4,096
     - 0x0010040A
   * - 5/6
     - 10
     - 10
     - 4
     - 4,096
     - 0x000A040A
   * - 7/8
     - 10
     - 8
     - 3
     - 4,096
     - 0x0008030A

The same settings apply to 8PSK, where a wrong hypothesis weighs the same.
They are tested with a noise deviation of 0.15 of the point amplitude on I
and Q (Es/N0 13.5 dB). 8PSK decodes at a lower Es/N0, where the right
hypothesis comes closer to the threshold, and settings for that operating
point have not been determined.

The timeout does not depend on the rate. Because it does not count before
carrier lock while the carrier lock timer runs, 4,096 symbols (the reset
value) cover at least four windows of 2^10 code bits even for BPSK.

5. Resolver lock and cycle slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A locked carrier enters resolver lock at a decision on a steady window that
leaves it on a valid hypothesis, which is a lock, a switch, or a current
hypothesis that is valid. It leaves resolver lock when it unlocks, at a
restart, and at every code bit that does not carry carrier lock. Resolver lock
therefore comes one to two windows after carrier lock when a hypothesis is
valid, and the hypothesis held in it was found on code bits received under
carrier lock.

A decision that switches the hypothesis of a carrier in resolver lock is a
cycle slip. So is the first code bit of a symbol that carries quarter_turn
(carrier chapter, section 5) when it comes in resolver lock, which can only
happen for OQPSK. Resolver lock is taken as it stands before the decision or
the turn, after the code bit has been checked for carrier lock. Switches and
turns outside resolver lock (carrier pull-in, the first steady window after
carrier lock, the first lock) and changes of map by a QPSK or OQPSK flip
(section 8.1) are never counted. Every 8PSK flip is counted as a cycle slip,
in resolver lock or not (section 8.2). A quarter turn and a switch on the
same code bit count once.

The rule that follows for a phase step of the received constellation is
given below for the settings of section 4 at the operating point.

* A 90 degree step of a QPSK carrier in either direction changes the map.
  Every such step that happens in resolver lock gives exactly one
  cycle slip, at the decision of the window that holds the step or of the
  next one.
* A 90 degree step of an OQPSK carrier is met by one quarter turn of the
  carrier loop at unchanged timing, within 64 symbols of the step (carrier
  chapter, section 5). The map
  and the phase stay, no code bit is gained or lost, and the stream comes back
  unrotated or inverted. Every such step in resolver lock gives exactly one
  cycle slip, at the turn.
* A 180 degree step changes no syndrome, so the resolver neither sees nor
  counts it. The framer counts it as a polarity slip at the next sync
  position once it is in LOCK and has settled the polarity after resolver
  lock (section 7), one to nine sync periods after both locks.
* A step before resolver lock is counted at most once, and never while its
  code bits lack carrier lock.
* Steps are counted one by one when at least three windows and three sync
  periods of the decoded stream separate them. Two 90 degree steps within one
  window can cancel, and a 180 degree step before the framer has settled the
  mark of a 90 degree one is not counted (framer chapter, section 5).
* A timing slip of a whole symbol moves the puncturing phase. Its
  re-resolution is counted as a cycle slip like a change of map.

An 8PSK step of a multiple of 45 degrees rotates the symmetry from (j, m) to
(j, m + k) for a step of k x 45 degrees. The rule for such a step in resolver
lock follows.

* At rates 1/2 and 3/4 every step changes the syndromes. It gives exactly one
  cycle slip, at the decision of the window that holds the step or of the
  next one, and the switch lands on the right symmetry (section 4), so the
  framer stays in LOCK and counts no polarity slip.
* At a rate with ties, a step that takes the symmetry out of its tie group is
  counted the same way. The switch lands on the right member for steps of
  -45 to +90 degrees, and for every step where the group holds no 180 degree
  partner.
* A step that keeps the symmetry inside its tie group (for example 180
  degrees at rate 7/8) changes no syndrome, and the resolver does not see it.
  A step that the switch takes to the wrong member (for example -90 degrees
  where the group holds the 180 degree partner) counts one slip at the
  switch. In both cases the framer then loses sync, and the flips of section
  8 recover the stream, each counted as one cycle slip. Such a step
  therefore counts up to G - 1 slips, where G is the group size, plus the
  one of the switch.

6. Code bits in error after a step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a 90 degree step at code bit s in window k the hypothesis changes at
the decision of window k or k + 1, so at most 2 x 2^w + L code bits are mapped
with the old hypothesis. They decode to at most R x (2 x 2^w + L) bits in
error, where R is the code rate, and the traceback of the decoder, at least 97
steps, can spread the errors by up to 97 bits on each side. If the new map
inverts the decoded stream, the framer then delivers the bytes up to the next
sync position with the old polarity, at most 204 bytes. These spans follow one
another, so the bytes in error form one run of at most B bytes in the
interleaved stream. For OQPSK the code bits in error are those between the
step and the quarter turn, at most 128, which is fewer than 2 x 2^w + L at
every rate, and a turn that inverts the stream is settled at the next sync
position in the same way, so the same run bound applies.

A run of B bytes reaches at most 12 + ceil(B / 204) codewords after
deinterleaving (12 branches of 17 bytes), and only those can be flagged. The
run covers at most two sync positions, so at framer_misses of 3 or more the
framer stays in LOCK and no packet is lost. The table gives the bound per
step at the settings of section 4, for QPSK and OQPSK alike.

.. list-table:: Packets flagged per step
   :header-rows: 1

   * - Rate
     - Window (code bits)
     - Code bits on the old hypothesis
     - Bytes in error, B
     - Packets flagged, 90 degree step of QPSK or OQPSK
     - Packets flagged, 180 degree step of any modulation
     - Packets lost
   * - 1/2
     - 256
     - 514
     - 262
     - 14
     - 14
     - 0
   * - 2/3
     - 512
     - 1,027
     - 315
     - 14
     - 14
     - 0
   * - 3/4
     - 1,024
     - 2,052
     - 422
     - 15
     - 14
     - 0
   * - 5/6
     - 1,024
     - 2,054
     - 444
     - 15
     - 14
     - 0
   * - 7/8
     - 1,024
     - 2,056
     - 455
     - 15
     - 14
     - 0

B is ceil((R x (2 x 2^w + L) + 194) / 8) + 1 bytes of decoded errors, the
last byte for a run that starts inside a byte, plus the 204 bytes of the old
polarity. A 180 degree step has no code bits on an old hypothesis, so its run
is the 204 bytes of the old polarity and the 25 bytes of the traceback, and
it reaches at most 14 codewords at every rate. The bound holds for BPSK, QPSK
and OQPSK.

An 8PSK switch that lands on the right symmetry never inverts the stream,
so B then has no 204 bytes of old polarity. At rates 1/2 and 3/4 a step is
counted as above with B of 58 and 218 bytes, which flags at most 13 and 14
packets and loses none. At the rates with ties a step recovered by flips
loses the packets between the framer's loss of sync and its next lock, a time
that section 8 bounds. It needs the steps to be spaced as section 5 states and carrier
recovery to stay locked through them.

7. Output
~~~~~~~~~

While the carrier is locked, hold-overs included, every code bit leaves on
resolver_viterbi as one svk_code_bit_item_t. A bit is sent when the carrier was
locked before the bit's own decision, and it is mapped with the hypothesis held
before that decision.

.. list-table:: Code bit item
   :header-rows: 1

   * - Field
     - Value
   * - tag
     - carrier and epoch of the symbol
   * - value
     - the mapped soft value of SOFT_WIDTH bits, sign-extended (for 8PSK u0,
       u1 or u2 of section 2.1)
   * - position
     - (n + p) mod L, 0 to L - 1
   * - resolution_change
     - 1 on the first code bit sent after a change of map, and on every code
       bit sent outside resolver lock

Maps are defined modulo 180 degrees, so a +90 degree and a -90 degree slip
from the same map lead to the same new map, and the decoded stream is inverted
after one of them only. The unit cannot observe the direction of a slip and
therefore leaves the polarity to the framer. It sets resolution_change on the
first code bit sent after every change of map, whatever caused it: a switch
of a locked carrier, a flip (section 8), and a lock that follows a lost lock
on a map other than the one last held. A quarter turn of an OQPSK carrier
counts as a change of map here, because the turn direction and so the new
polarity are not known either. The first lock after a restart and a
change of phase alone do not count as a change of map. Because a decision takes effect from the next code
bit, the marked bit is the code bit after the decision when the carrier stays
locked, and the first code bit sent after a new lock otherwise.

Carrier recovery can also make a quarter turn while the resolver is unlocked,
before the first lock after a restart or after a lost lock, because the turn
needs only carrier lock. No code bit is sent then and no slip is counted, but
the turn is still a change of map. The first code bit sent after the next
lock is therefore marked, also when that lock is the first after a restart or
takes the map last held, so the framer settles the polarity again whichever
way the turn went.

Every code bit sent outside resolver lock is marked as well, because the
carrier loop can still turn by 180 degrees there. The framer therefore
settles the polarity again at its first sync byte with a known group phase
after resolver lock, and an inversion from before that byte is never counted
as a polarity slip. The state before the bit's own decision applies, and a
bit without carrier lock is outside resolver lock.

8. Tie groups and flips
~~~~~~~~~~~~~~~~~~~~~~~

8.1 QPSK and OQPSK at rate 5/6
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At rate 5/6 the input 1, 1, 0, 1, 0 repeated encodes to X1 Y1 Y2 X3 Y4 X5 =
0 1 0 1 0 1, so inverting every second code bit adds a codeword. For QPSK and
OQPSK this inverts the Q rail, and map 0 has exactly the same syndromes as map
3 at the same phase, as has map 1 with map 2. The window search then picks the
lower map of the pair. A pulse on framer_resolver_flip[c] (the framer has
hunted for its programmed time) is consumed by carrier c's next code bit. If at
that bit the carrier is locked at rate 5/6 with QPSK or OQPSK and the window
decision does not change the hypothesis, the map is replaced by the other map
of its pair (0 and 3, 1 and 2) at the same phase and kept. The next windows tie
the two maps and do not switch back, because a tie never leads by more than the
margin. In every other case the pulse is dropped.

A BPSK carrier at rate 5/6 has no such pair. The mirror of map 0 inverts every
second code bit, which for serial BPSK code bits is no rotation of the
constellation, and the map that would hold it is not available to BPSK. The
flip is therefore dropped for BPSK at every rate, and the carrier stays on
map 0.

8.2 8PSK
^^^^^^^^

Two 8PSK symmetries with the same m mod 4 read the same triple through the
same order and differ only in the inversion of c0 (j changed, map XOR 8), of
c0 and c1 (m + 4, map XOR 4) or of c1 (both, map XOR 12), in every symbol.
Where that pattern, repeated in every symbol, is a codeword of the punctured
code at the phase, the two hypotheses give the same syndromes on every
stream and tie. Code bit n sits at slot n mod 3 of its symbol and at position
(n + p) mod L, so for L of 3 and 6 the ties depend on the phase. The table
lists the map changes that tie, computed from the check equations and the
encoder (section 11). Every symmetry s ties with s XOR each listed value and
with no other hypothesis.

.. list-table:: 8PSK ties (map XOR)
   :header-rows: 1

   * - Rate
     - Phase 0
     - Phase 1
     - Phase 2
     - Phase 3
     - Phase 4
     - Phase 5
     - Phase 6, 7
     - Group size
   * - 1/2
     - none
     - none
     -
     -
     -
     -
     -
     - 1
   * - 2/3
     - 4
     - 12
     - 8
     -
     -
     -
     -
     - 2
   * - 3/4
     - none
     - none
     - none
     - none
     -
     -
     -
     - 1
   * - 5/6
     - 12
     - 8
     - 4
     - 12
     - 8
     - 4
     -
     - 2
   * - 7/8
     - 4, 8, 12
     - 4, 8, 12
     - 4, 8, 12
     - 4, 8, 12
     - 4, 8, 12
     - 4, 8, 12
     - 4, 8, 12
     - 4

At rate 2/3 the input 1010... gives X = Y = 1010..., and the serial pattern
110 at phase 0 is the codeword behind the 180 degree tie. A tie member that
is not the transmitted symmetry decodes to the data XOR a periodic pattern,
so the framer never locks on it. A first lock takes the lowest member.

A pulse on framer_resolver_flip[c] is consumed as in section 8.1. If at that
bit an 8PSK carrier is locked at a rate and phase with a group of more than
one member, and the window decision does not change the hypothesis, the
symmetry s is replaced by the next member of its group at the same phase and
kept. In a group of two the next member is the other one. In a group of four
it is s XOR 4 when bits 3 and 2 of s are equal and s XOR 8 otherwise, so
symmetry 0 cycles through 0, 4, 12, 8. Every such flip is counted as a cycle
slip and sets resolution_change on the next code bit sent. In every other
case the pulse is dropped.

Bits sent before carrier lock count towards the map timeout too, so a first
lock can take more flips than G - 1. From carrier lock on, at most G - 1
flips reach the transmitted member, each after at most framer_map_timeout x
1,632 decoded bits out of confirmed lock (framer chapter, section 8), the
first of them possibly sooner, and the same holds after a step that the
framer has to recover. From the first hypothesis lock,
at most 2 x 2^w + L code bits after carrier lock, the framer locks within

  F = R x (2 x 2^w + L) + ((G - 1) x framer_map_timeout + H + 1) x 1,632

decoded bits, where R is the code rate and H is framer_hits (0 taken as 1),
as long as no false candidate holds a flip back (framer chapter, sections 8
and 9). At framer_hits 0 and 1 the framer can lock up to one period after F
(framer chapter, section 9). Its false locks count as decoding and keep the
lock timer from running out.
After the last flip, the H + 1 periods cover the decoded bits still on their
way to the framer under the old map, the wait for the first sync byte under
the new map and the H - 1 periods to lock (framer chapter, section 8).
An 8PSK symbol carries 3 R decoded bits. A carrier that decodes below the
lock threshold of carrier recovery is held only by decoding, so its lock
timer must cover F:

  256 x carrier_lock_timeout x 3 R >= F

At the settings of section 4 with framer_map_timeout of 4 and H of 3 this
asks for a carrier_lock_timeout of at least 18, 27, 15, 24 and 42 at rates
1/2 to 7/8. The reset value of 64 covers every rate. A QPSK or OQPSK carrier
at rate 5/6 has the pair of section 8.1 (G = 2) and 2 R decoded bits per
symbol, and the register chapter (section 5) applies the same rule to it.

9. Events and status
~~~~~~~~~~~~~~~~~~~~

The outputs to svk_regs, svk_acq and svk_carrier are listed below. Events
are one-clock pulses in the clock after the code bit that raises them.

.. list-table:: Status and events
   :header-rows: 1

   * - Output
     - Meaning
   * - resolver_carrier_lock[c]
     - hypothesis lock, the locked state of section 4 in which code bits are
       sent, hold-overs included, whatever the carrier lock. Carrier recovery
       takes it with frame sync lock as decoding
   * - resolver_regs_lock[c]
     - resolver lock (section 5), never high without resolver_carrier_lock[c]
   * - resolver_regs_hypothesis[c]
     - map in bits 6:3, phase in bits 2:0 (the last one held, also while
       unlocked). Maps of BPSK, QPSK and OQPSK leave bits 6:5 at zero
   * - resolver_regs_slip[c]
     - cycle slip, a switch in resolver lock (section 5) or an 8PSK flip
       (section 8)
   * - resolver_regs_timeout[c]
     - resolver_timeout counted symbols passed without lock (below)
   * - resolver_acq_request[c]
     - equal to resolver_regs_timeout[c]
   * - resolver_acq_request_parity[c]
     - preload_parity of the symbol whose code bit raised the timeout, valid with
       resolver_acq_request[c]

The timeout counter counts symbols while the carrier is unlocked and their
code bits carry carrier lock. It restarts from zero at every timeout, at every
lock, at a restart and at every code bit without carrier lock, a time that the
carrier's own lock timer covers. The event is raised by the first
code bit of the symbol that brings the count to resolver_timeout, so timeouts
come every resolver_timeout symbols while carrier recovery holds lock and no
hypothesis is valid.

A symbol that was still in the queue when a preload of its carrier was applied
carries the preload parity from before that preload. Its timeout is raised and
counted like any other, but the acquisition engine ignores its request
(acquisition engine chapter, section 3), so it starts no second job.

When carrier_lock_timeout is 0 the carrier lock timer is off and nothing else
would retry a preload that never reaches carrier lock. The counter then also
counts code bits without carrier lock, and timeouts come every
resolver_timeout symbols while the carrier is unlocked, whatever the carrier
lock.

10. Flow control, restart and idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Symbols enter a FIFO of 32 symbols, and carrier_resolver_ready is high while
it has room. The symbol register behind the FIFO holds a symbol for one clock
per code bit and takes the next symbol in the clock after its last code bit
leaves, so the unit takes a BPSK symbol every clock, a QPSK or OQPSK symbol
every two clocks and an 8PSK symbol every three. A symbol of an old epoch or
of a disabled carrier leaves the register in one clock without a code bit.
Code bits advance through the unit only while resolver_viterbi is not
stalled.

Within the rate rules of the register chapter (section 7) the register is
busy for at most 3 x 80 / 333.33, that is 0.72, of the clocks while
resolver_viterbi is ready, and the FIFO absorbs the symbols that the
carriers deliver close together. The FIFO then never fills and
carrier_resolver_ready stays high, so the resolver never holds carrier
recovery, timing recovery or the filter engine.

On a restart of carrier c the unit clears c's code bit count, weights, lock,
resolver lock, hold-over, hypothesis, timeout, steady state and pending flip. Symbols and code bits of c whose epoch
differs from the current one, or of a disabled carrier, are dropped, and so is
a symbol of c that arrives in the clock of its restart. A stale code bit that
already sits in the output register stays there until resolver_viterbi
accepts it. resolver_regs_idle[c] is driven from a flop and reports the clock
before. It is low in the clock after any clock in which a symbol or code bit of
c with an old epoch is held in the FIFO, the symbol register or the
pipeline, or such a symbol is presented on carrier_resolver_item. From the clock after the one with regs_restart[c] on, a
high resolver_regs_idle[c] therefore means that the unit holds nothing of an
earlier epoch of c in that same clock.

11. Unit tests
~~~~~~~~~~~~~~

The unit tests drive the resolver with soft symbols from the encoder and
channel of the test model and compare the final state, the events and the
emitted code bits with the transmitted stream. The expected map and phase come
from the transform applied to the symbols, never from the unit. A reference of
the rules of sections 2 to 9, written from this chapter, runs every case
except the flips, whose pulse reaches the unit at a time that the stimulus
does not fix, and every code bit sent, every event and the final state must
equal its own. The quarter-turn cases set quarter_turn on chosen symbols, and
the slips and marks that section 5 and section 7 give for them are listed in
the plan from the carrier lock of the stimulus, so the reference is checked
against the plan as well as the unit against the reference.

.. list-table:: Resolver unit tests
   :header-rows: 1

   * - Target
     - Stimulus
     - Checks
   * - ``make test-resolver_checks``
     - Check taps of the package against the encoder, and the 8PSK tie table
       of the package against the encoder of the framing chapter and the
       check taps
     - Every codeword satisfies every check at every rate and phase. Every
       inversion pattern of section 8.2 ties at exactly the phases where its
       periodic pattern is a codeword, found by GF(2) elimination over the
       periodic encoder and again from the check taps, and the package table
       equals that list
   * - ``make test-resolver_hypotheses``
     - 16 carriers, every rate, map and phase of BPSK, QPSK and OQPSK, slips,
       flips, a timeout case under carrier lock and one without carrier lock
       and with the carrier lock timer disabled, every rate at its setting
       of section 4 with
       code-bit noise deviations of 0.25 and 0.3 (QPSK) and 0.25 (BPSK),
       pull-in cases whose constellation turns four times while carrier lock
       is low, cases that lose carrier lock for two windows while the
       constellation turns by 90 degrees, rate 5/6 steps after a flip onto a
       map that swaps I and Q, and a signal lost after lock at rates 1/2 and
       3/4, and quarter turns flagged on QPSK (rate 1/2) and OQPSK (rates
       1/2 and 3/4) symbols before hypothesis lock, in hypothesis lock before
       resolver lock, without carrier lock, after carrier lock returns and in
       resolver lock, and on the decision bit of a QPSK switch at rate 2/3
     - Lock, hypothesis lock, map and phase, one timeout per 300 symbols in
       both timeout cases, no slip event or timeout where none is due,
       resolution marks, the last 800 code bits, the reference, and a lost
       signal sent through one hold-over window and unlocked at the second.
       For the quarter turns, one slip at the first code bit of every turn in
       resolver lock and none elsewhere, one slip for a turn and a switch on
       the same bit, a mark on the next code bit sent and on every bit sent
       outside resolver lock, and every code bit sent from the first decision
   * - ``make test-resolver_8psk``
     - 16 carriers, every rate at its setting of section 4 with a noise
       deviation of 0.15 of the point amplitude on I and Q, and at the window
       of 2^9 code bits and a deviation of 0.1 every symmetry of 8PSK at every
       rate and phase, steps of 45, -45, 90, -90, 135 and 180 degrees
       in resolver lock at rates 1/2 and 3/4 and of 45, 90, -45 and -90
       degrees at the rates with ties, 180 degree steps inside a group of
       four, flips through every kind of tie group and flips that are
       dropped at rates 1/2 and 3/4, symmetry 15 at phase 7 at rate 7/8
       reached by two flips, and steps of 90, 45 and -45 degrees at rates 7/8,
       5/6 and 2/3 after flips onto a conjugated member
     - Hypothesis lock on a member of the transmitted symmetry's tie group,
       map and phase read from bits 6:3 and 2:0, the last 800 code bits, one
       slip per step that leaves a tie group and none for a step inside one,
       one slip and one mark per flip applied, the code bits before the first
       and after the last flip, the transmitted symmetry after a step that
       follows flips, and for every case without flips each code
       bit sent, event and final state equal to the reference. The stimulus
       generator first checks that noise-free symbols under every symmetry
       decide to their own code bits through the table of section 2.1
   * - ``make test-resolver_flow``
     - 16 carriers with resolver_viterbi always ready, symbols offered at
       fixed clocks: BPSK in every clock, QPSK in every second, 8PSK in every
       third, one 8PSK symbol beside three BPSK symbols in every six clocks,
       and groups of two 8PSK symbols of every carrier back to back at 0.24
       symbols a clock. The groups end with twelve symbols of one carrier
       back to back and its restart while they are queued
     - carrier_resolver_ready never low while a symbol is offered, the peak
       FIFO level equal to that of a clock-by-clock model of section 10, every
       code bit sent, final state and map equal to the reference, and after
       every restart that drops code bits an idle report that falls in the
       next clock and rises within 104 clocks
   * - ``make test-resolver_hypotheses_corner``
     - The plan of ``test-resolver_hypotheses`` on a 1-carrier build with
       3-bit soft values
     - As above
   * - ``make test-resolver_8psk_corner`` (run by ``make test-extended``)
     - The plan of ``test-resolver_8psk`` on a 1-carrier build with 3-bit
       soft values
     - As above
   * - ``make test-resolver_steps`` (run by ``make test-extended``)
     - A 90 degree step at every symbol of a window after resolver lock,
       every rate at its setting of section 4, code-bit noise deviation 0.25
     - The reference counts exactly one slip within two windows of the step
       and sends every code bit from the first decision on, and the unit
       equals the reference
