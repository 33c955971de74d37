Flit, SECDED code and link
==========================

The flit fields follow *TPNoC: An Efficient Topology Reconfigurable NoC Generator*, section 3.3,
Table 2 (head, tail, VC ID, DestID, SrcID, payload). The poison bit, the SECDED code and its
bit ordering are the team's own specification; the reference paper has no error protection.

Header
------

``hdr_t`` (``ORI_TYPEDEF_NOC`` in ``rtl/include/ori_typedef.svh``), most significant field first:

========  ======================  ===========================================================
field     width                   meaning
========  ======================  ===========================================================
head      1                       first flit of a packet
tail      1                       last flit of a packet (a single-flit packet has both)
poison    1                       the packet's data is not trustworthy (section "Errors")
vc        2                       message class (``ori_pkg::vc_id_w``: clog2 of the three
                                  classes, whatever ``vc_per_class``)
dst       clog2(routers)          destination node ID = router index
src       clog2(routers)          source node ID
========  ======================  ===========================================================

Header width: 13 bits on the edge-compute fabric (16 routers), 11 on the sensor hub (8 routers).
Every flit carries the full header, as in the reference paper.

Flit
----

``flit_t`` = ``{hdr_chk, hdr, pl_chk, payload}``. The header codeword is ``{hdr_chk, hdr}``, the
payload codeword ``{pl_chk, payload}``.

==============  ================  ================
codeword        edge-compute      sensor hub
==============  ================  ================
header          (19,13)           (16,11)
payload         (72,64)           (39,32)
flit            91 bits           55 bits
==============  ================  ================

SECDED code (team specification)
--------------------------------

For ``k`` data bits the code has ``r`` check bits, the smallest ``r`` with
``2^(r-1) >= k + r`` (``ori_pkg::secded_chk_w``). A codeword is ``c = {chk[r-1:0],
data[k-1:0]}``: codeword bit ``i < k`` is data bit ``i``, bit ``k + j`` is check bit ``j``.

Parity-check matrix ``H`` (``r`` rows, ``k + r`` columns), a Hsiao code (all columns of odd
weight):

* column of check bit ``j``: the unit vector ``e_j`` (only row ``j`` set);
* columns of the data bits: list every ``r``-bit value ``v`` whose population count is odd and at
  least 3, ordered by population count and then by numeric value (ascending); data bit ``i``
  takes the ``i``-th value of that list. Row ``j`` of a column is bit ``j`` of the value.

Encoding: ``chk[j] = XOR over i of (data[i] AND h_i[j])``.

Decoding: syndrome ``s = H * c`` over GF(2), that is the recomputed check bits XOR the received
ones.

* ``s == 0``: no error.
* ``s`` equal to a column of ``H``: a single-bit error in that bit; it is flipped, in data or
  check bits, so the corrected output is again a codeword. Flag ``single``.
* any other ``s`` (every nonzero even-weight syndrome, and odd-weight ones that match no column):
  uncorrectable. Flag ``double``. The data are passed through uncorrected.

Every single-bit error is corrected and every double-bit error detected; errors of three or
more bits may be miscorrected, as with any SECDED code.

Link
----

Per direction between an output port and the input port it faces:

* forward ``link_fwd_t`` = ``{lnk, flit, valid[VCs-1:0]}``: ``valid`` is one-hot or zero; the
  bit set names the physical VC (buffer) the flit goes to and the credit it consumed;
* backward ``link_bwd_t`` = ``{lnk, credit[VCs-1:0]}``: one credit per physical VC per cycle,
  any combination.

``VCs`` is the physical VC count ``ori_pkg::num_vc(Cfg) = 3 * vc_per_class``: 3 on the mesh and
the hub, 6 on the torus.

``lnk`` is the link layer's field (link document, "Link words"): with ``Cfg.link_retry = 0`` it
is one bit, driven 0 and read by nothing, and everything in this section holds as written. With
``Cfg.link_retry = 1`` the forward ``lnk`` carries ``{chk, gen, seq}`` (the forward control
codeword is ``{lnk, valid}``), the backward ``lnk`` is the whole backward codeword with
cumulative credit counts, acknowledgement and NACK, and ``credit`` is driven 0 and not read.

The sender's output register is the link register: ``valid`` and ``flit`` are flop outputs, and
the receiver uses the flit in the cycle it arrives. Credits are flop outputs of the receiver and
are usable by the sender in the cycle they arrive (zero bubble). Without the link layer the
valid and credit wires are not protected (see the known-issues list); with it they are covered
by check bits and retry (link document).

The header's ``vc`` field (the class) must agree with the class of the one-hot ``valid``:
the receiver (``ori_link_rx``, in routers and NIs) decodes the class of the valid as the OR of
each class's ``vc_per_class`` valid bits and compares it with the header's ``vc`` after
correction; a disagreement is ``ErrVcMismatch`` and the flit is treated as one with a bad header
(router specification, "Errors"). Credit accounting uses ``valid`` only, so a corrupt header
never disturbs it.

Both ends of a link may run on gated clocks (router specification, "Clock gating"). A set
``valid`` bit or credit bit enables the receiver's clock gate combinationally in the cycle it
arrives, and a sender keeps its clock on while its link register holds a flit or its credit
register holds a credit, so a link word is present for exactly one cycle of the ungated
clock, as without gating. With the link layer the backward word is a level and the forward
control field changes with every word sent: the sender's and receiver's wake-up outputs (link
document, "Module ports": the backward word differs from the last good one, the forward
control field differs from the previous one) are arrival terms of the gate enable, and their
busy flags keep the clock while entries wait for an acknowledgement or the receiver drops.

Credit flow control
-------------------

The sender keeps one counter per VC that starts at the receiver's buffer depth, is decremented
when a flit is granted to that output VC and incremented by a returned credit. A VC may be
granted when its counter is nonzero or a credit arrives in the same cycle. The receiver returns
one credit for each flit that leaves its buffer, and for each flit it discards. The loop (grant,
link register, arrival and grant at the receiver, credit register) is 3 cycles, below both
buffer depths (6 and 4), so one VC streams one flit per cycle. Toward an NI ejection port,
whose buffer has no bypass, the loop is 4 cycles, equal to the hub's NI buffer depth of 4, so
one flit per cycle still streams there, with no margin.

With ``Cfg.link_retry = 1`` returned credits are usable one cycle after their backward word
arrives (link document, "Cumulative credits"): the loop is 4 cycles between routers, within
both buffer depths, and 5 toward an NI ejection port, above the hub's NI buffer depth of 4,
where one VC then streams 4 flits in 5 cycles (the edge fabric's depth of 6 covers it).

A packet must not be addressed to its own router: at the local input that is a route back to
the input port, which is a route error (router specification, "Route computation").

Message classes
---------------

As the reference paper maps them (section 3.3): class 0 responses (B, R), class 1 write data
(W), class 2 requests (AW, AR). The header's ``vc`` field is the class and is fixed end to end,
so a header never changes along its path; routers forward codewords as they are, except to set
poison or to close a truncated packet.

Message classes and physical VCs
--------------------------------

Each class has ``vc_per_class`` physical VCs (``ori_pkg::cfg_t.vc_per_class``, 1 or 2; 2 on the
torus, 1 on the mesh and the hub). Physical VC ``v = c * vc_per_class + s`` for class ``c`` and
sub-VC ``s``: with one VC per class ``v = c`` (VC0 responses, VC1 write data, VC2 requests, as
in the first release); with two, VC0 and VC1 are the responses' sub-VCs 0 and 1, VC2 and VC3
write data's, VC4 and VC5 the requests'. The link's one-hot ``valid`` names the physical VC;
the header names only the class, so moving a packet from sub-VC 0 to sub-VC 1 at a torus
dateline (router specification, "Torus route computation") changes no header bit and no
check bit.

NI flit ports inject every class on its sub-VC 0 (``v = c * vc_per_class``) and accept flits on
every physical VC of a class at ejection: a router ejects a packet on the sub-VC it arrived on.
Per class the ejection side takes one packet at a time from the class's VC buffers (network
document, "ori_ni_flit_port"), so the unpacker sees whole packets per class as before.

Header check bits: the header's width does not depend on ``vc_per_class``; the edge-compute
torus (16 routers) has the edge mesh's 13-bit header and (19,13) code.
