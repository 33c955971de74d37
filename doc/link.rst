Link layer with retry
=====================

Specification of the link layer that runs under the VC and credit layer on every link of the
fabric (router to router, NI flit port to router, router to NI flit port), so that no soft
error on a link loses or poisons a packet. It refines the architecture, section "Link layer with
retry"; the refinements and their reasons are listed at the end. The scheme is the team's own
specification; the reference paper (*TPNoC: An Efficient Topology Reconfigurable NoC
Generator*) has no link layer. Go-back-N with cumulative acknowledgement and cumulative
flow-control counts is the usual data-link-layer practice (PCI Express flow-control updates are
cumulative in the same way).

Configuration
-------------

``cfg.link_retry`` (``ori_pkg::cfg_t``) switches the link layer on every link of a fabric.
The edge-compute fabric ships with it on (``EdgeCfg`` and ``EdgeYxCfg`` of ``ori_cfg_pkg``);
the sensor hub ships with it off (``HubCfg``), since the hub is the configuration that must
pass the layout gate in partitions of at most 40,000 cells, and the link layer adds the
link-layer log (about 4,100 cells per router position, known-issues list) and the growth of
every router (integration guide, "Router area with the link layer").

* ``link_retry = 0``: the hardware is the one of the router document and the flit document,
  section "Link": one-hot valid forward, one credit bit per VC backward, no sequence number, no
  replay buffer. The link-layer fields of the link types (section "Link words") are one bit
  each, driven 0 and read by nothing; the link-layer outputs (events, counters, fire flags) are
  constant zero and the injection inputs are ignored.
* ``link_retry = 1``: every sender (router output port, NI injection port) instantiates
  ``ori_link_sender`` and every receiver (router input port, NI ejection port) instantiates
  ``ori_link_receiver``. Both ends of a link always have the same setting, because the whole
  fabric is built from one configuration.

Constants (``ori_pkg``), the same on every configuration:

=====================  =====  ====================================================================
name                   value  meaning
=====================  =====  ====================================================================
``LinkReplayDepth``    4      replay buffer entries per sending port (section "Replay depth")
``LinkSeqW``           3      link sequence number width; sequence space 8 = 2 x replay depth
``LinkRetryLimit``     8      replays in a row without progress that mark the link failed
=====================  =====  ====================================================================

Derived width: ``link_cred_w(cfg) = clog2(max(vc_depth, ni_depth) + 1)``, the width of one
cumulative credit count: 3 on the edge-compute fabric (depth 6) and on the sensor hub (depth
4). ``ori_pkg::MaxLinkSeqW`` (8) and ``ori_pkg::LinkInjMaskW`` (32) bound the widths below; the
elaboration checks that they fit.

Sequence space
--------------

Every flit sent on a link has a sequence number ``seq`` of ``LinkSeqW`` bits, counted modulo 8
over all VCs of the link in the order the flits are first sent; both ends reset to 0. At most
``LinkReplayDepth`` = 4 flits are unacknowledged at any time (the replay buffer holds them), so
every sequence number that can be on the link or in an acknowledgement lies within 4 of the
receiver's expected number, and a space of 8 > 4 values is never ambiguous (go-back-N needs a
space larger than the window). Differences of sequence numbers are taken modulo 8.

Link words
----------

Each direction of a link carries one word per cycle; both are register outputs (the sender's
link register, the receiver's backward register). Both words are protected by the Oriole-NoC
SECDED code of the flit document (section "SECDED code": the same parity-check columns,
``ori_secded_enc``), used here for detection only: a word whose syndrome is nonzero is bad,
and nothing in it is corrected. The code has minimum distance 4, so every error of up to three
bits in a word is detected.

Forward control codeword (14 bits on both shipped configurations, ``NumVc`` = 3):

=============================  =======  =========================================================
bits                           field    meaning
=============================  =======  =========================================================
``[NumVc-1:0]`` = [2:0]        valid    one-hot VC of the flit in this word; zero: no flit (idle)
``[NumVc+2:NumVc]`` = [5:3]    seq      flit: its sequence number; idle: the next sequence
                                        number the sender will send (its send pointer)
``[NumVc+3]`` = [6]            gen      the sender's replay generation (section "Lost NACK,
                                        without a timeout")
``[NumVc+4]`` = [7]            pre_hdr  flit: its header codeword was uncorrectable when it was
                                        offered to the sender (section "Errors that enter the
                                        link"); idle: 0
``[NumVc+5]`` = [8]            pre_pl   flit: its payload codeword was uncorrectable when it was
                                        offered to the sender; idle: 0
``[13:9]``                     chk      5 check bits, check bit j at bit 9 + j
=============================  =======  =========================================================

Data width ``FwdDataW = NumVc + LinkSeqW + 3`` = 9, check width ``secded_chk_w(9)`` = 5. In
``link_fwd_t`` the valid bits stay in the field ``valid`` and the rest of the codeword is the
field ``lnk = {chk, pre_pl, pre_hdr, gen, seq}`` (11 bits); the forward control codeword is
``{lnk, valid}``. The check bits cover ``pre_hdr`` and ``pre_pl`` like every other field, so a
mark damaged on the link is a control-check failure, never a wrong verdict on the flit.

Backward codeword (20 bits on both shipped configurations, ``link_cred_w`` = 3):

===========================  =========  ===========================================================
bits                         field      meaning
===========================  =========  ===========================================================
``[3v+2:3v]``, v = 0..2      cum[v]     cumulative credit count of VC v, modulo 8 (bits [8:0])
``[11:9]``                   seq        the receiver's expected sequence number ``exp``: every
                                        flit before it is acknowledged
``[12]``                     nack       the receiver is dropping flits until ``exp`` arrives
``[13]``                     gen        the receiver's replay generation
``[19:14]``                  chk        6 check bits, check bit j at bit 14 + j
===========================  =========  ===========================================================

Data width ``BwdDataW = NumVc * link_cred_w + LinkSeqW + 2`` = 14, check width 6. In
``link_bwd_t`` the whole codeword is the field ``lnk``; the field ``credit`` is driven 0 and
not read when ``link_retry = 1``. There is one sequence field: an ACK is a word with
``nack = 0`` (everything before ``seq`` accepted), a NACK a word with ``nack = 1`` (everything
before ``seq`` accepted, ``seq`` itself and everything after it dropped). Backward words are
levels, sent in every cycle, not pulses: a corrupted word is ignored and the next good word
carries the same information.

The injection masks of ``ori_pkg::link_inj_t`` index these codewords: ``fwd_mask`` bit i flips
bit i of the forward control codeword, ``bwd_mask`` bit i bit i of the backward codeword; mask
bits at and above the codeword width (14, 20) are ignored.

Receiver
--------

State: ``exp`` (expected sequence number, reset 0), ``drop`` (dropping after a NACK, reset 0),
``rgen`` (receiver generation, reset 0), ``cum[v]`` (cumulative credit counts, reset 0).

Classification of the word arriving in cycle t, in this order:

1. ``ctrl_bad``: the forward control codeword has a nonzero syndrome, or its valid field has
   more than one bit set, or its valid field is zero and ``pre_hdr`` or ``pre_pl`` is set (a
   word the sender never sends).
2. Otherwise the word is *current* unless ``drop = 1`` and ``gen != rgen``. A word that is not
   current was sent before the sender saw the receiver's last NACK; it is dropped silently (no
   event, no state change), whatever it carries.
3. A current word is *in sequence* when its ``seq`` equals ``exp``, for a flit and for an idle
   word alike (an idle word names the sender's next number, which equals ``exp`` when nothing
   was lost).
4. A current flit in sequence is classified on its codewords as received, with ``hdr_bad``
   (the header codeword is uncorrectable, or its corrected ``vc`` field does not name the VC
   of its valid bit), ``pl_bad`` (the payload codeword is uncorrectable) and ``poison`` (the
   poison bit of the corrected header, used only when ``hdr_bad = 0``), in this order:

   a. ``hdr_bad`` and ``pre_hdr = 0``: *header link error* (the header was correctable when
      it entered the link).
   b. ``hdr_bad`` and ``pre_hdr = 1``: *header error before the link*; the payload is not
      examined.
   c. ``pl_bad``, ``pre_pl = 0`` and ``poison = 0``: *payload link error*.
   d. ``pl_bad``, ``pre_pl = 0`` and ``poison = 1``: *payload link error on a poisoned flit*.
   e. ``pl_bad`` and ``pre_pl = 1``: *payload error before the link* (whatever ``poison``).
   f. otherwise (``hdr_bad = 0``, ``pl_bad = 0``): *good*.

   Cases b, d, e and f are *accepted*; a and c are not.

Actions in cycle t (state updates at the end of t):

=========================================  ================================================  ==========
word                                       action                                            event
=========================================  ================================================  ==========
``ctrl_bad``                               not accepted; ``drop = 0``: NACK (below);         LinkErrCtrl
                                           ``drop = 1``: no state change
not current                                not accepted, no state change                     none
current idle, in sequence                  ``drop = 1``: ``drop <= 0`` (the sender has sent  none
                                           nothing at or after ``exp`` since the NACK)
current idle, not in sequence              NACK                                              LinkErrSeq
current flit, not in sequence              not accepted, NACK                                LinkErrSeq
4a header link error                       not accepted, NACK                                LinkErrHdr
4c payload link error                      not accepted, NACK                                LinkErrPl
4d payload link error on a poisoned flit   accepted: ``exp <= exp + 1``, ``drop <= 0``       LinkErrPl
4b header error before the link            accepted: ``exp <= exp + 1``, ``drop <= 0``       none
4e payload error before the link           accepted: ``exp <= exp + 1``, ``drop <= 0``       none
4f good flit                               accepted: ``exp <= exp + 1``, ``drop <= 0``       none
=========================================  ================================================  ==========

NACK: ``drop <= 1``, ``rgen <= !rgen``. A NACK is therefore issued once per error that shows
the sender's current attempt failed, never for the words that follow it in flight (they carry
the old generation and are not current). Under ``drop = 1`` a control-check failure issues no
new NACK: the next good word of the current generation shows whether the expected flit was
lost (it then arrives out of sequence, or an idle word names a later number) and NACKs then.
Events report the received ``seq`` in ``rcv_seq`` (zero for ``LinkErrCtrl``, where it is not
trustworthy) and ``exp`` in ``exp_seq``, in the arrival cycle t, combinationally, at most one
per cycle (priority in the table's order).

An accepted flit is handed to the VC and credit layer (``ori_link_rx``: arrival state machine,
buffer write or bypass) exactly as a flit arriving on a link without retry; a flit that is not
accepted never reaches it: it is not written into a VC buffer, wins no stage-1 grant, returns
no credit and changes no arrival state. Single-bit header and payload errors of an accepted flit
are corrected in place and counted as without retry (router document, section "Errors"); a
single-bit error is never a reason for a replay. Header-side and payload error events
(``hdr_err_o``, ``pl_err_o``) are reported only for accepted flits; with ``link_retry = 1`` an
uncorrectable header or payload that arose on the link is reported by the link events instead
and replayed, and poison and drain act on the errors that were already in the flit when it
entered the link (cases 4b and 4e, section "Errors that enter the link").

Backward word, register, loaded at the end of every cycle t and on the link in t+1:
``cum[v]`` plus the credits of VC v that fall due in t (a flit that left the buffer, or an
accepted flit discarded by the arrival state machine: up to two per VC and cycle), and
``seq``, ``nack``, ``gen`` as updated at the end of t (``exp``, ``drop``, ``rgen`` after the
actions above), with their check bits. Bit flips of ``link_inj_i.bwd_mask`` are applied at the
register input while ``bwd_arm`` is set, and ``link_inj_bwd_fire_o`` is set in that cycle
(combinationally from ``bwd_arm``; the injected word is on the link in t+1).

Sender
------

State: replay buffer of ``LinkReplayDepth`` = 4 entries in flops (flit, one-hot VC and the
two marks ``pre_hdr``, ``pre_pl`` of section "Errors that enter the link"), entry
index = sequence number modulo 4; pointers (sequence numbers) ``ack`` (oldest unacknowledged),
``snd`` (next to send), ``hi`` (one past the highest number ever sent: an entry below it that
is sent again is a replay), ``wr`` (next to write), reset 0, with ``ack <= snd <= hi <= wr``
modulo 8 and ``wr - ack <= 4``; ``sgen`` (sender generation, reset 0); per VC the last good cumulative
count ``cum_q[v]`` (reset 0) and the credit counter (reset to the receiver's depth); the replay
count ``rcnt`` (replays since the last progress), the count ``bcnt`` of bad backward words in
a row, the failed flag.

Link register, loaded at the end of every cycle with, in this priority:

1. ``snd != wr`` (a replay or a backlog is pending): entry ``snd`` is sent, ``snd <= snd + 1``;
   a new flit offered in this cycle is written at ``wr`` and waits (``wr <= wr + 1``).
2. Otherwise a new flit offered in this cycle (the router's stage 2, the NI's arbitration
   winner) is sent and written at ``wr`` in the same edge: ``snd <= snd + 1``,
   ``wr <= wr + 1``. This is the error-free path: the replay buffer is written beside the
   link register and adds no cycle.
3. Otherwise an idle word: valid 0, ``seq = snd``.

Every word carries ``gen = sgen``, for a flit the marks ``pre_hdr`` and ``pre_pl`` of its
replay-buffer entry (for a new flit sent in the cycle it is offered, the detector's verdict of
that cycle; section "Errors that enter the link"), for an idle word ``pre_hdr = pre_pl = 0``,
and check bits computed from the word's own valid, seq, gen and marks. The flit entering the
link register may have header and payload bits flipped by the flit injection at the
link-register site (``inj_i`` with ``pre = 0``, reliability document), and the control
codeword by ``link_inj_i.fwd_mask`` while ``fwd_arm`` is set, only in a word carrying a flit;
the replay buffer holds the flit as it was offered, so a replay sends it without the flip.
Both fire outputs are set in the cycle the word enters the link register. An injection at the
link-register site in every flit of a VC corrupts the replays too; such a link ends failed
(section "Link failure"). The flit injection at the site before the replay buffer (``inj_i``
with ``pre = 1``) flips the flit before it is offered to the sender: the replay buffer holds
the flipped flit and the detector sees it (section "Errors that enter the link").

Backward word arriving in cycle t, checked in t, acted on at the end of t:

* Bad (nonzero syndrome, or ``seq - ack > hi - ack``, a number the sender has not sent):
  ignored, event ``LinkErrBwd`` in t (``exp_seq`` = ``ack``, ``rcv_seq`` = the word's ``seq``),
  ``bcnt <= bcnt + 1``.
* Good: credits: per VC ``inc[v] = cum[v] - cum_q[v]`` (modulo 2^link_cred_w) is added to the
  credit counter at the end of t, ``cum_q[v] <= cum[v]``; the count is usable from t+1.
  Acknowledgement: ``ack <= seq`` (entries before ``seq`` are free from t+1). ``bcnt <= 0``.
  Progress: the word acknowledges something (``seq != ack``) or nothing is unacknowledged
  (``wr = ack``); then ``rcnt <= 0``.
* Good with ``nack = 1`` and ``gen != sgen``: a replay starts: ``snd <= seq``, ``sgen <= gen``,
  ``rcnt <= rcnt + 1`` (progress of the same word does not clear it), ``link_perf_o.retry`` in
  t. From t+1 the link register sends entries ``seq, seq+1, ..., wr-1`` in their original order
  across VCs (the first on the link in t+2), then new flits. A NACK that arrives during a replay
  (the receiver found the replay itself corrupted) restarts the replay from its ``seq`` the same
  way; a flit in the link register in cycle t is still sent, with the old generation, and the
  receiver drops it silently.
* Good with ``nack = 1`` and ``gen = sgen``: the NACK was already served; acknowledgement and
  credits only.

Replayed flits take no credit: a flit's credit is consumed once, by its stage-1 grant (router)
or its arbitration grant (NI), before its first sending, and the receiver's buffer slot stays
reserved for it until it is accepted. ``link_perf_o.replay`` is set in each cycle in which the
link register holds a flit sent again from the replay buffer (a register decode).

Grant condition: a new flit may be granted to the port only when the replay buffer will have
room: ``credit_avail_o[v] = credit available for v && (wr - ack) <= LinkReplayDepth -
Lookahead``, with ``Lookahead`` the cycles from the grant to the link register (2 at a router
output: stage 1 to stage 2 to link register; 1 at the NI injection port). Both terms are
register decodes.

Lost NACK, without a timeout
----------------------------

A NACK is a level: every backward word carries ``nack``, ``gen`` and ``seq`` while the
receiver drops, so a corrupted NACK word is ignored and the next good one starts the replay.
The generation bit makes a repeated NACK (the same generation) harmless and a new NACK (a new
generation) visible even when its ``seq`` is the same. A NACK of a new generation is issued
only in response to a current word, that is one the sender sent after serving the previous
NACK, so the receiver never toggles twice before the sender has served one toggle, and one bit
of generation cannot alias. The remaining loss, the replayed expected flit itself lost on the
forward link, is caught by the next current word of any kind: a flit or an idle word with a
later sequence number (``LinkErrSeq``, new NACK). Liveness needs no timer: the sender sends a
word in every cycle, and idle words carry its send pointer.

A spurious NACK (a control-check failure on an idle word) makes the sender replay what is
unacknowledged, possibly nothing; the receiver leaves ``drop`` on the first in-sequence current
word (flit or idle).

Cumulative credits
------------------

The receiver counts every credit that falls due per VC modulo 2^link_cred_w and sends the count
in every backward word. The sender adds the difference to its last good count. A corrupted word
is ignored; the next good word carries a larger count and restores the credits the corrupted
one carried, so no credit is lost and none is made up. Between two good words at most the
receiver's depth of credits falls due (the sender cannot have more flits outstanding), so a
difference of link_cred_w bits is never ambiguous. Credits returned in cycle t (due at the
receiver) are in the backward word in t+1 and usable by the sender in t+2: the credit loop is 4
cycles with retry (3 without) between routers, within the minimum buffer depth of 4 that the
configuration check requires, so one VC still streams one flit per cycle. Toward an NI ejection
port (no bypass) the loop is 5 cycles: above the sensor hub's NI buffer depth of 4, where one
VC streams 4 flits in 5 cycles; the edge fabric's depth of 6 covers it.

Replay depth
------------

Error-free streaming never stalls on the replay buffer: a flit written at the end of cycle c-1
(entering the link register) is on the link in c, accepted in c, acknowledged by the backward
word in c+1, and its entry is free from c+2. With one flit per cycle at most two entries are
occupied in any cycle, and the grant condition with ``Lookahead`` 2 allows a grant at two
occupied entries, so 4 entries cover one link round trip plus the two flits already granted.

Link failure
------------

``rcnt`` counts replays started since the last progress (section "Sender"), ``bcnt`` bad
backward words in a row (a stuck or broken backward path, which shows no NACK at all). When
either reaches ``LinkRetryLimit`` (8), in the cycle of the backward word that makes it so, the sender reports ``LinkErrFail`` on
``link_tx_evt_o`` (``exp_seq`` = ``ack``, ``rcv_seq`` = the word's ``seq``), and from the
next cycle ``link_perf_o.failed`` stays 1 until reset; the event is reported once. In the cycle
of ``LinkErrFail`` no ``LinkErrBwd`` is reported even when that word is bad (one event per
cycle). Both
counts saturate at the limit. Traffic on a
failed link goes on unchanged: the sender keeps serving NACKs and sending, so a link with a
burst of errors that recovers delivers every flit in order, and a dead link holds its flits
(their packets stall behind it, with back-pressure, and the MI timeout answers their
transactions). Rerouting around a failed link is left to a later release; the flag and the
event are its input.

Errors that enter the link
--------------------------

An uncorrectable codeword can already be in a flit when it is offered to the sender: a
double-bit upset in a router's VC buffer or stage-1 register, an NI's flit after encoding, or a
payload that an earlier port poisoned (poison sets the header's poison bit and leaves the
payload as received, router document, section "Errors"). Such an error is not a link error.
The replay buffer holds the flit as it was offered, so a replay carries the same error; if the
receiver NACKed it, every replay would be NACKed again and the link would end failed after
``LinkRetryLimit`` replays, stopping all traffic through it, where without the link layer one
packet is poisoned or drained. The link layer therefore separates the two:

* (a) A poisoned flit's payload is no reason for a NACK: a payload that is uncorrectable on
  arrival while the corrected header has ``poison = 1`` is accepted (case 4d or 4e of the
  receiver's classification).
* (b) An uncorrectable codeword that was already in the flit when it entered the link is
  marked by the sender and accepted by the receiver (cases 4b and 4e), so it reaches the error
  path of the team's architecture, section "Errors and reliability" (poison, drain to the
  tail, capture, counters) exactly as without the link layer, at the same port (the receiving
  input port, or the NI ejection port) and with the same ``err_type_e``.
* (c) An uncorrectable codeword that arose on the link is still NACKed and replayed (cases 4a
  and 4c), as before.

Mechanism: detector at the sender
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sender checks each new flit as it is offered (``nxt_flit_i``), beside the replay-buffer
write: two detection-only SECDED decodes (``ori_secded_dec``, only the ``double`` output used)
of the header codeword ``{hdr_chk, hdr}`` and of the payload codeword ``{pl_chk, payload}``.
``pre_hdr`` = the header codeword is uncorrectable, ``pre_pl`` = the payload codeword is
uncorrectable. Both marks are written into the flit's replay-buffer entry in the same edge as
the flit, and every sending of the flit (first and replayed) carries them in the forward
control codeword (section "Link words"), under its check bits. A flit with a single-bit error
is not marked: a further single-bit link error makes it uncorrectable on arrival, and its
replay (with only the first error) is then corrected.

The alternative, recognising at the receiver a replay that arrives damaged in the same way
(the same syndrome at the same sequence number), was not chosen:

* It costs a NACK and a replay for every error before the link, so such an error moves the
  retry and replayed-flit counters and ``rcnt``, and it adds a link round trip of latency to
  every packet behind it on the link.
* It cannot tell an error before the link from a link fault that repeats (a stuck wire, an
  injection at the link-register site with ``every`` set), which must fail the link.
* It needs a syndrome register and compare per receiver in the stage-1 acceptance path, and a
  rule for a replay that is damaged differently.

The sender's detector needs no state beyond two bits per replay-buffer entry and decides on
the first sending.

Cost
~~~~

* Area per sender (router output port, NI injection port): one header and one payload
  detection decode (the syndrome XOR trees and the column compare of the ``double`` flag; the
  correction outputs are left unconnected and removed by synthesis), two flops per
  replay-buffer entry (8), two more data bits into the forward control encoder and two more
  link-register flops; per receiver two more bits into the control check. The link gets two
  more forward wires (forward control codeword 12 -> 14 bits).
* Timing, router: the detector is in stage 2, on the crossbar output, not in stage 1. Its path
  is the crossbar output -> syndrome XOR tree (payload (72,64): about 5 XOR2 levels) -> column
  compare and ``double`` (about 6 levels) -> select with the replay-buffer entry's marks
  (``snd != wr``, a register decode; 1 level) -> the marks' columns XORed into the check bits
  already encoded from the other fields (1 level) -> link register. It adds about 13 levels to
  stage 2 (payload correction, poison re-encode, crossbar, injection XOR), which is not the
  router's critical path; stage 1 is unchanged by the sender.
* Timing, NI injection port: the flit offered is the encoders' output, a codeword by
  construction, so only a flip of the site before the replay buffer can make it uncorrectable.
  The syndrome of ``codeword XOR mask`` is the syndrome of the mask, and the ``double`` flag
  depends on the syndrome only, so ``ori_ni_inject`` computes the marks with the same detector
  on the injection masks (registers of the error log), ANDed with the site's fire, and gives
  them to its sender (``PreExt`` = 1, ``nxt_pre_i``): nothing is added to the grant, select and
  encode path but that AND. A simulation-only assertion of the sender (``PreMatchesFlit``)
  checks that the marks equal the detector's verdict on the flit itself.
* Receiver (stage 1 of the router, the NI ejection port): the classification adds the marks
  and the corrected poison bit to the acceptance ``acc_o``: two AND-OR levels after the header
  and payload ``double`` flags, in the acceptance path that joins ``front_ok`` at the last AND
  of stage 1 (router document, "Stage-1 critical path"); the control check's XOR trees take
  two more inputs (9 instead of 7 data bits). Route computation, the allocators and the request
  terms are untouched.
* The error-free path keeps the two-cycle router and every latency figure: no register, cycle
  or stall is added; a marked flit is sent in the same cycle as an unmarked one.

Events, counters and capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per case, for a flit that router (or NI) R sends on its output port toward input port ``q`` of
router S (``q`` = 5 for the NI ejection port; log ports of the reliability document):

==============================  ===========================  ===================================  ==========================
case                            S's receiver                 S's error log (ERR_*)                R's sender (LINK_* of R)
==============================  ===========================  ===================================  ==========================
4a header link error            not accepted, NACK,          nothing for this arrival; the        ``retry`` (LINK_CNT k 5),
                                LinkErrHdr: LINK_CNT of S    replay is checked afresh             ``replay`` per flit sent
                                port ``q`` k 2, LINK_CAP                                          again (k 6)
4c payload link error           not accepted, NACK,          as 4a                                as 4a
                                LinkErrPl: LINK_CNT k 3,
                                LINK_CAP
4d payload link error, poisoned accepted, LinkErrPl:         nothing (poison is already set: no   nothing
                                LINK_CNT k 3, LINK_CAP       ErrPlUncorr, as without the link
                                                             layer)
4b header error before the      accepted, no link event      ``hdr_err_o[q]`` ``ErrHdrUncorr``    nothing
link                                                         (``ErrVcMismatch`` for a header
                                                             that decodes good with the wrong
                                                             ``vc``): ERR_CNT port ``q`` k 1
                                                             (k 5), ERR_CAP; the arrival state
                                                             machine discards and drains, or
                                                             rebuilds a poisoned tail
4e payload error before the     accepted, no link event      poison clear: router S stage 2       nothing
link                                                         sets poison, ``pl_err_o[q]``
                                                             ``ErrPlUncorr``: ERR_CNT port ``q``
                                                             k 3, ERR_CAP; NI ejection: the
                                                             egress error path (poisoned R or W
                                                             beat, or a head-flit payload
                                                             discarded) and ``ErrPlUncorr`` at
                                                             port 5. Poison set: nothing
4f good                         accepted                     single-bit corrections as usual      nothing
==============================  ===========================  ===================================  ==========================

No error before the link moves a counter or a flag of the link-layer log (LINK_CNT,
LINK_CAP, LINK_STATUS, ``rcnt``, ``bcnt``, ``failed``): such a flit is acknowledged like a
good one. A header error before the link is reported one port later than the place it arose
(at S, not at the router whose buffer held it), as without the link layer, where the header is
checked only on arrival. A payload error that arises in a router's VC buffer or stage-1
register is found by that router's own stage-2 payload check (poison and ``ErrPlUncorr`` at
that router's input port) and the flit leaves poisoned with ``pre_pl = 1``: S accepts it
without an event (case 4e, poison set). Its header codeword is re-encoded by the poison path,
so it is correctable at the detector.

Errors of both kinds in one flit: the classification's order decides. A header that was
uncorrectable at entry (``pre_hdr = 1``) takes the flit to case 4b whatever the link did to
its payload (the flit is discarded or rebuilt as a poisoned tail). A payload that was
uncorrectable at entry (``pre_pl = 1``) with a header damaged on the link (``pre_hdr = 0``,
``hdr_bad``) is case 4a: NACK and replay, and the replay then arrives as case 4e.

Limits of the mechanism: errors of three or more bits in one codeword may be miscorrected
(flit document, "SECDED code") and are not classified reliably; in particular a header that
was damaged before the link into a correctable codeword with a different ``vc`` field is not
marked (the detector checks the codeword, not the ``vc`` field) and is NACKed on every
sending, so its link ends failed. A mark is a statement about the flit as offered: an upset
inside the replay buffer's own flops after the write is not marked and is NACKed on each
replay (the replay buffer is the link layer's state, like the link register).

Module ports
------------

Both modules take ``Cfg`` (with ``Cfg.link_retry = 1``), the link types of ``ORI_TYPEDEF_NOC``
and ``flit_t``; ``NumVc = ori_pkg::num_vc(Cfg)``. All ports are in the NoC clock domain,
``rst_ni`` is the asynchronous active-low reset.

``ori_link_sender`` (parameters ``Cfg``, ``Depth`` = the receiver's buffer depth per VC,
``Lookahead`` = 1 or 2, ``PreExt`` (default 0: the detector reads ``nxt_flit_i``; 1: the
marks come in on ``nxt_pre_i``), ``flit_t``, ``link_fwd_t``, ``link_bwd_t``):

======================  ===  =====================  ==============================================
port                    dir  type                   meaning
======================  ===  =====================  ==============================================
``clk_i``, ``rst_ni``   in   logic                  clock, reset
``consume_i``           in   [NumVc-1:0]            one-hot0: a flit of VC v was granted this cycle
                                                    (takes a credit; its flit arrives on ``nxt_*``
                                                    ``Lookahead - 1`` cycles later)
``credit_avail_o``      out  [NumVc-1:0]            a grant for VC v is allowed this cycle (credit
                                                    and replay-buffer room; register decode)
``nxt_valid_i``         in   [NumVc-1:0]            one-hot0 VC of the new flit offered this cycle
``nxt_flit_i``          in   flit_t                 the new flit as offered (the pre-replay
                                                    injection site is applied before it); the
                                                    detector of ``pre_hdr``, ``pre_pl`` reads it
``nxt_pre_i``           in   [1:0]                  ``{pre_pl, pre_hdr}`` of the new flit, used with
                                                    ``PreExt`` = 1 only (default 0)
``flit_flip_i``         in   flit_t                 XOR mask on the flit entering the link register
                                                    (the link-register injection site)
``enter_valid_o``       out  [NumVc-1:0]            VC of the flit entering the link register this
                                                    cycle (new or replayed), for the flit injection
``link_inj_i``          in   ori_pkg::link_inj_t    fwd_arm, fwd_mask used (bwd part ignored)
``link_inj_fire_o``     out  logic                  the forward injection is applied this cycle
``out_fwd_o``           out  link_fwd_t             link register
``out_bwd_i``           in   link_bwd_t             backward word from the receiver
``evt_o``               out  ori_pkg::link_evt_t    LinkErrBwd, LinkErrFail (cycle of the word)
``perf_o``              out  ori_pkg::link_perf_t   retry, replay, failed
``busy_o``              out  logic                  state that needs the clock (below)
``wake_o``              out  logic                  the backward word differs from the last good
                                                    one: clock-gate arrival term (below)
======================  ===  =====================  ==============================================

``ori_link_receiver`` (parameters ``Cfg``, ``Depth``, ``flit_t``, ``link_fwd_t``,
``link_bwd_t``):

======================  ===  =====================  ==============================================
port                    dir  type                   meaning
======================  ===  =====================  ==============================================
``clk_i``, ``rst_ni``   in   logic                  clock, reset
``in_fwd_i``            in   link_fwd_t             arriving word
``hdr_bad_i``           in   logic                  the arriving header is uncorrectable or names
                                                    another VC (from the header check beside it)
``hdr_poison_i``        in   logic                  the poison bit of the corrected arriving header
                                                    (from the same check; read only when
                                                    ``hdr_bad_i = 0``)
``acc_o``               out  logic                  the arriving flit is accepted (combinational,
                                                    late: gates buffer write and grant use)
``leave_i``             in   [NumVc-1:0]            a credit falls due: a flit left the buffer
``disc_i``              in   [NumVc-1:0]            a credit falls due: an accepted flit discarded
``in_bwd_o``            out  link_bwd_t             backward register
``link_inj_i``          in   ori_pkg::link_inj_t    bwd_arm, bwd_mask used (fwd part ignored)
``link_inj_fire_o``     out  logic                  the backward injection is applied this cycle
``evt_o``               out  ori_pkg::link_evt_t    LinkErrCtrl/Seq/Hdr/Pl (arrival cycle)
``busy_o``              out  logic                  state that needs the clock (below)
``wake_o``              out  logic                  the forward control field differs from the
                                                    previous one: clock-gate arrival term (below)
======================  ===  =====================  ==============================================

The payload check for ``pl_bad`` is inside the receiver (a detection-only SECDED decode of the
payload codeword as received); the header check is the existing one of ``ori_link_rx``, whose
result comes in on ``hdr_bad_i`` and the corrected poison bit on ``hdr_poison_i``
(``ori_link_rx`` output ``hdr_poison_o``).

A bench of one pair connects ``out_fwd_o`` to ``in_fwd_i`` and ``in_bwd_o`` to ``out_bwd_i``
(optionally through a fault model that flips bits of the codewords), drives ``consume_i`` only
while ``credit_avail_o`` is set, and offers the granted flit on ``nxt_*`` ``Lookahead - 1``
cycles later (Lookahead 1: in the same cycle), drives ``hdr_bad_i`` from a SECDED check of the arriving header, and
models the receiver's buffer: ``acc_o`` writes a flit, ``leave_i`` empties it.

Clock gating. ``wake_o`` is the link layer's arrival term: a short path, a compare of the
link wires (register outputs of the other end) with local registers, that the router ORs into
its per-port arrival term of the clock-gate enable and the NI flit port into its
``link_wake_o`` for the NI gate (router document, "Clock gating"; network document,
``ori_ni_flit_port``). Like a valid or credit bit without the link layer, it opens the gate in
the cycle the change arrives, for the edge that ends that cycle, so a wake-up costs no cycle.

* Sender: ``wake_o`` is set while the backward word on ``out_bwd_i`` differs from the last
  good word, kept in registers: the cumulative counts ``cum_q``, the acknowledged number
  ``ack``, and the nack, generation and check bits of the last good word (three registers
  kept for this compare; all reset to the all-zero codeword, the receiver's reset word). A
  good word that differs carries credits, an acknowledgement, a NACK or the end of a drop; a
  word with bad check bits always differs from a good one, whichever field was hit, so a link
  stuck on bad words keeps its sender clocked and ``bcnt`` counts to the failure limit.
* Receiver: ``wake_o`` is set while the forward control field ``lnk`` on ``in_fwd_i``
  differs from the one of the previous clocked cycle (a register), so a control word damaged
  while the clock was off is seen even when it carries no valid bit.

``busy_o`` is the state that needs the clock, and includes ``wake_o``: of the sender while
the replay buffer holds an entry or a flit is offered; of the receiver while ``drop = 1`` or a
credit is due. It only loads the gate's hold count (router document, "Clock gating"); since
every such state follows a clocked arrival, the count covers it (assertion ``BusyCovered``).
An armed link injection (``link_inj_i.fwd_arm`` or ``bwd_arm``, registers of the link-layer
log) is an arrival term too, so a backward-word injection, whose fire output follows its arm,
never fires while the clock is off.

Where it sits
-------------

Router input port (``ori_router_input``), stage 1: the receiver's checks (control codeword,
sequence compare, payload detection) run beside route computation, on the word as received;
``acc_o`` joins the late accept of ``ori_link_rx`` in the same place as the header check of the
router document (section "Pipeline"): it gates the VC buffer write enable and the flag that lets
the allocators use a grant (``front_ok``), never the route computation or the request terms.
A rejected bypassing flit gives up its grant as a flit with a corrected header does.
Router output port (``ori_router_output``), stage 2: the crossbar output is the sender's
``nxt_flit_i``; the sender's link register is the output link register. The NI injection port
(``ori_ni_inject``) offers its arbitration winner; the NI ejection port (``ori_ni_eject``) runs
the receiver beside its header check.

Zero-load timing is unchanged: two cycles per router, and the link layer adds no cycle on the
error-free path. Measured by ``make test`` on the edge-compute network bench (routers' clock
gates not enabled in these two tests; the gated figure, with the link layer off, is
``network_gating_edge``'s):

==================================================  ====================  ====================
figure (target)                                     ``link_retry = 0``    ``link_retry = 1``
==================================================  ====================  ====================
zero-load head-flit latency corner to corner (18)   17 cycles             17 cycles
average latency at offered load 0.1                 14.20 cycles          14.20 cycles
saturation throughput (>= 0.30 flits/node/cycle)    0.597                 0.595
test                                                ``network_perf_edge``  ``network_perf_edge_retry``
==================================================  ====================  ====================

Under errors, ``network_perf_edge_retry_err`` (run by ``make test``; the network bench's
``+NET_INJ_PER=1000``: a two-bit header or payload flip on a random VC after every 500 to
1,500 flits on every sending port, 0.963 per 1,000 flits as injected, the zero-load head pass
without errors) measured 14.12 cycles at offered load 0.1 (zero-load reference 13.34 under the
same errors) and 0.599 flits/node/cycle at saturation, with every one of the 1,324 errors
ended by one replay (3,498 flits sent again) and all 73,495 packets checked delivered once,
in order and unchanged. The two runs draw different random traffic (73,464 packets in the
error-free run, 73,495 here; accepted 0.0977 and 0.0979 at offered 0.1): the latency under
errors is 0.08 cycles below the error-free run's and the saturation throughput 0.004 above,
so the cost of the errors is smaller than the difference the traffic alone makes, which was
not measured separately (one seed each). The figures have no target (the requirements give
none under errors).

The ``link_retry = 1`` column is the shipped edge fabric (bench configuration 4); the
``link_retry = 0`` column is the same fabric with the link layer off, a bench configuration
of the VC and credit layer alone (network bench configurations 0 and 1). The unit benches
whose link agents drive one-hot valids and credit pulses (router, error-injection router and
NI flit port benches) also run the fabric with the link layer off
(``ori_tb_cfg_pkg::vc_layer_cfg``); the link layer is tested on link pairs, on a router
(``link_router_*``), in the network bench and at the top level.

Events and counters of a port: ``link_rx_evt_o`` (receiver of input port p / NI ejection),
``link_tx_evt_o`` and ``link_perf_o`` (sender of output port p / NI injection),
``link_inj_i``, ``link_inj_fwd_fire_o`` (sender of output port p), ``link_inj_bwd_fire_o``
(receiver of input port p), on ``ori_router``, ``ori_ni_flit_port``, ``ori_network`` and the
endpoint wrapper; all zero with ``link_retry = 0``. ``ori_ni_flit_port`` also has
``link_wake_o`` (clock gating above).

Refinements of the architecture
-------------------------------

* One sequence field in the backward word serves ACK and NACK (a NACK acknowledges everything
                                                    before the number it names): the NACK carries no information beyond the expected number.
* A replay-generation bit in both directions: it separates flits sent before and after the
                                                    sender served a NACK, which makes a repeated NACK level-signalled and loss-tolerant without
                                                    a timer.
* Idle words carry the send pointer, so a lost last flit is detected by the next idle word.
* Credits returned are usable one cycle after their backward word arrives, not in the same
                                                    cycle: the backward check sits in front of the counter, and a zero-bubble path through it
                                                    would lengthen stage 1. The credit loop becomes 4 cycles, still within every buffer depth.
* The replay buffer doubles as the output queue during a replay: flits granted before the NACK
                                                    was seen are written behind the replayed ones, since stage 2 cannot stall.
* A failed link keeps operating; the architecture's online rerouting is the later user of the
                                                    flag.
* Errors that enter the link are told apart by the sender's detector and two marks in the
  forward control codeword (section "Errors that enter the link"), the first of the two ways
  the architecture leaves open.
