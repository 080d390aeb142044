Patiala-MD interface specification
==================================

Patiala-MD is the material-decomposition front end of a photon-counting CT
detector module. It takes raw four-bin counter frames, one pixel a beat, and
turns each pixel into MATERIALS signed line integrals (water, iodine and
calcium at the default build) with a flag byte. Every view ends with a
trailer beat. The block corrects each bin for count rate, takes the
logarithm against per-pixel air references and the tube flux, replaces bad
pixels from their row neighbours and evaluates one polynomial per material on
eight Horner lanes. Calibration tables are fetched from system memory by the
block's own AXI4 read master and switched in only between views. Software
sees a 32-bit APB register file and one level interrupt.

This document describes what is seen at the ports and registers. The
reference model and the tests are written from it, and where the RTL and this
document disagree, this document decides which one is fixed.

Notation
--------

The following notation is used for the arithmetic.

* rnd(v, s) = floor((v + 2^(s-1)) / 2^s) for s >= 1, on signed values (round
  half up), and rnd(v, 0) = v.
* satN(v) clamps v to the signed N-bit range, usatN(v) clamps to
  [0, 2^N - 1].
* G = max(MATERIALS, 3), TERMS(d) = C(BINS + d, d), SLOTS(d) = G * TERMS(d),
  ROUNDS(d) = ceil(SLOTS(d) / LANES) and ROWS = ROUNDS(MAX_DEGREE).
* PPV stands for the PIXELS_PER_VIEW value sampled at a view's header.
* Qm.n is an unsigned fixed-point format with m integer and n fraction bits
  unless it is called signed.

Configuration
-------------

One configuration struct (``pmd_cfg_t`` in ``pmd_pkg``) carries every build
parameter. The default build is set by the ``PMD_*`` defines.

============  =======  ==============================================  ==============
field         default  supported                                       define
============  =======  ==============================================  ==============
BINS          4        2 to 6                                          PMD_BINS
MATERIALS     3        1 to 8                                          PMD_MATERIALS
MAX_DEGREE    3        2 to 4                                          PMD_MAX_DEGREE
LANES         8        4, 8 or 16                                      PMD_LANES
PIXELS_MAX    4096     a power of two from 256 to 16,384               PMD_PIXELS_MAX
GROUPS        64       a power of two from 2 to 256                    PMD_GROUPS
ROW_MAX       64       a power of two from 4 to PIXELS_MAX             PMD_ROW_MAX
============  =======  ==============================================  ==============

MATERIALS is limited to eight by the OUT_SHIFT, STAT_MIN and STAT_MAX
register windows. PIXELS_MAX must be a multiple of 64 because the bad-pixel
map is stored 64 pixels a word, and we keep it a power of two.

ROW_MAX is the longest row for which the neighbour modes (charge-sharing
compensation and 2x2 binning) can run. It sizes the line buffers of the
neighbour unit and the row of partial block sums.

The top level also takes ADDR_W (AXI address width, default 32, up to 64) and
ID_W (AXI ID width, default 4).

Derived sizes at the default build:

=====================================  =================================  =======
size                                   rule                               default
=====================================  =================================  =======
terms per material at degree d         TERMS(d)                           35
slots per pixel                        SLOTS(d)                           105
lane rounds per pixel                  ROUNDS(d)                          14
bank rows per group                    ROWS                               14
coefficient image per group            ROUNDS(d) * LANES 32-bit words     112
output TDATA width                     max(16 * MATERIALS + 8, 56)        56
reorder depth and credits              2 * LANES                          16
=====================================  =================================  =======

Performance
~~~~~~~~~~~

With no output stall, the front end (count-rate correction, neighbour window,
logarithm and bad-pixel replacement) takes F cycles a pixel, and two more log
cycles on the first pixel of a view for the flux norm. F is max(BINS + 2, 5)
for a view with every mode off, and 3 * BINS for a view with charge sharing,
pile-up correction or both in effect. With charge sharing on, the two
charge-sharing products of each bin share the log unit's multiplier with the
log interpolation. With pile-up correction on, the count-rate corrector's
multiplier takes 3 * BINS products a pixel: two for the gain, BINS - 1 spill
coefficients, BINS - 1 spills and BINS bin gains. The Horner lanes
take ROUNDS(d) cycles a pixel. The front end starts a pixel no later than it
hands the previous one to the lanes, so a view of PPV pixels takes at most

.. code-block:: text

   (PPV - 1) * max(ROUNDS(d), F) + max(ROUNDS(d), F + 2)

cycles, measured between equivalent points of consecutive back-to-back views
(a single view with pipeline fill and drain measures slightly more). When the
lanes limit the rate with two cycles to spare (ROUNDS(d) >= F + 2), the flux
norm is hidden and a view takes at most ROUNDS(d) * PPV cycles. When the front
end limits it (ROUNDS(d) <= F), a view takes at most F * PPV + 2 cycles.

At the default build and degree 3 (ROUNDS 14, F + 2 = 8 with every mode off
and 14 with a mode on) this is 14 cycles a pixel at 425 MHz over a view of
4,096 pixels in every mode. The ``throughput`` run checks this bound at the
input and at the output, and the ``throughput.charge_sharing`` and
``throughput.pileup`` runs repeat it with charge sharing on and with both
modes on.

With 2x2 binning in effect (see 2x2 binning), the count-rate corrector and
the neighbour unit still take every physical pixel at F cycles, with F as
above for the other modes of the view, and the log unit, the replacer, the
lanes and the output see one beat a block. The blocks of a block row are
formed while its second row arrives, one every two pixels, so the lanes may
limit that row. With W = ROW_PIXELS, H = ceil(PPV / W), BW = ceil(W / 2) and
BH = ceil(H / 2), a binned view of PPV input pixels takes at most

.. code-block:: text

   BH * (W * F + max(W * F, BW * ROUNDS(d) + F)) + W * F + 2

cycles between equivalent points of consecutive back-to-back views. At the
default build and degree 3 with W = 64 and PPV = 4,096 this is 27,202 cycles
(6.64 an input pixel) with binning alone and 49,922 cycles (12.19 an input
pixel) with binning and charge sharing or pile-up correction, both inside
the 14 cycles an input pixel of a view without binning. The
``throughput.binning`` and ``throughput.binning.all_modes`` runs check the
bound and the 14 cycles an input pixel at the default build, and
``throughput.binning.bins2`` and ``.bins6`` the bound on those builds.

Air-drift tracking adds no cycle a pixel. The first pixel of a view that
clears or copies waits until the updates of the pixels before it have been
applied (see Air-drift tracking). The wait falls in the two flux-norm cycles
of that pixel, so the bounds above hold unchanged, except where a view
without charge sharing follows a view with it. There the last bin of the
pixel before leaves the log unit only one cycle ahead of the first bin of the
new view, and that first pixel may start up to 2 cycles later than the bound
gives, with the log unit's input held for up to 2 cycles. This happens only
at the first view after a commit that turns charge sharing off, or at a
ROW_WIDE view that follows a view with charge sharing, and only when that
view clears or copies. The ``throughput.drift`` and
``throughput.drift.all_modes`` runs check them at the default build, and
``throughput.drift.bins2`` and ``.bins6`` on those builds.

With sinogram compression in effect, the compressor codes one code a cycle,
MATERIALS + 1 cycles a pixel (4 at the default build), and F of the view is
the larger of F above and MATERIALS + 1. The bounds above then hold with that
F. At the default build and every swept build at three materials the front end
or the lanes are slower than the compressor, so the figures are unchanged:
``throughput.compress`` and ``throughput.compress.all_modes`` check 14 cycles
a pixel at the default build, and ``throughput.compress.bins2`` and ``.bins6``
the bounds on those builds. Only a build with many materials and few terms,
such as MATERIALS 8 with BINS 2 at degree 1, is limited by the compressor.
At the end of a compressed view the compressor empties its stages and sends
the view's last data beats and its trailer before it takes the first beat of
the next view. Where the other units are faster, a view limited by the
compressor therefore takes at most (MATERIALS + 1) * PPV + 8 cycles. Where
they are slower, the packer's reorder entries hold the next pixels while the
compressor ends a view, and the bounds above are unchanged.

The compressor adds one cycle of latency to every beat of a view without
compression, its output register. With compression, the code of material m
of a pixel enters the packer m + 3 cycles after the compressor takes the
pixel's beat, and the flags code MATERIALS + 3 cycles after, with the output
ready. A data beat is offered on ``m_axis`` from the cycle after the packer
holds all of its bits.

The count-rate corrector runs one schedule a mode. When a pixel's pile-up
mode differs from that of the pixel before it, which happens only at the
first pixel of a view after a commit that changed MODES.PILEUP, the pixel
may start up to F cycles later than the bound gives. A view with charge sharing on holds about one row in the
neighbour unit, which adds about ROW_PIXELS * F cycles of latency but no
cycles a pixel while the next view has charge sharing on too. A view without
charge sharing in effect that follows one with it waits for that flush and
may take up to ROW_PIXELS * 3 * BINS cycles (ROW_PIXELS of the view before)
more than the bound gives.

Ports of pmd_top
----------------

All ports are synchronous to ``clk_i``. Inputs are sampled on its rising edge.

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - port
     - dir
     - width
     - description
   * - clk_i
     - in
     - 1
     - single clock, 425 MHz
   * - rst_ni
     - in
     - 1
     - active-low reset, asserted asynchronously and released through a
       two-flop synchronizer
   * - s_axis_tdata
     - in
     - BINS * 16
     - counter frame, bin b at [16b+15:16b]
   * - s_axis_tuser
     - in
     - 1
     - marks a header beat
   * - s_axis_tvalid
     - in
     - 1
     -
   * - s_axis_tready
     - out
     - 1
     - the input has no TLAST, TKEEP or TID
   * - m_axis_tdata
     - out
     - max(16 * MATERIALS + 8, 56)
     - pixel beat or trailer
   * - m_axis_tlast
     - out
     - 1
     - set on trailer beats only
   * - m_axis_tvalid
     - out
     - 1
     -
   * - m_axis_tready
     - in
     - 1
     -
   * - m_axi_arid
     - out
     - ID_W
     - always 0
   * - m_axi_araddr
     - out
     - ADDR_W
     - always 8-byte aligned
   * - m_axi_arlen
     - out
     - 8
     - 0 to 15
   * - m_axi_arsize
     - out
     - 3
     - always 3 (8 bytes)
   * - m_axi_arburst
     - out
     - 2
     - always 1 (INCR)
   * - m_axi_arcache
     - out
     - 4
     - always 4'b0011
   * - m_axi_arprot
     - out
     - 3
     - always 0
   * - m_axi_arvalid
     - out
     - 1
     -
   * - m_axi_arready
     - in
     - 1
     -
   * - m_axi_rid
     - in
     - ID_W
     - must be 0, the ID of every request, and is not checked
   * - m_axi_rdata
     - in
     - 64
     -
   * - m_axi_rresp
     - in
     - 2
     - anything but OKAY aborts the list
   * - m_axi_rlast
     - in
     - 1
     -
   * - m_axi_rvalid
     - in
     - 1
     -
   * - m_axi_rready
     - out
     - 1
     - high whenever the block is out of reset
   * - s_apb_paddr
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - s_apb_psel, s_apb_penable, s_apb_pwrite
     - in
     - 1 each
     - APB4
   * - s_apb_pwdata
     - in
     - 32
     -
   * - s_apb_pstrb
     - in
     - 4
     - byte enables of a write
   * - s_apb_pprot
     - in
     - 3
     - ignored
   * - s_apb_prdata
     - out
     - 32
     -
   * - s_apb_pready
     - out
     - 1
     - one wait state on every access, low in reset
   * - s_apb_pslverr
     - out
     - 1
     - see Registers
   * - irq_o
     - out
     - 1
     - level, OR of (IRQ_STATUS & IRQ_ENABLE)

The AXI read master keeps RREADY high because every table sink takes one beat
a cycle.

Every output is driven from a register except ``s_axis_tready``, which also
depends on ``s_axis_tvalid`` and ``s_axis_tuser`` in the same cycle (a header
beat is held while the view before it is padded or waits for room, as Views
states). AXI4-Stream allows a receiver's ready to wait for valid. These are the
only paths from an input port to an output port, and every other input,
``m_axis_tready`` included, ends at registers. The constraints give every
port a maximum input and output delay of 30 % of the period (705 ps at
425 MHz), a minimum input delay of 5 % and a minimum output delay of 0, so
each of the two paths has 940 ps of the period inside the block. The logic
around the block must fit the rest of the period on these two paths.

Reset
-----

There is one clock and one reset domain. ``rst_ni`` is asserted
asynchronously and the internal reset is released on the second rising edge
of ``clk_i`` after ``rst_ni`` rises.

While ``rst_ni`` is low, and until the internal reset is released, no port
accepts or offers a transfer: ``s_axis_tready``, ``m_axis_tvalid``,
``m_axi_arvalid``, ``m_axi_rready``, ``s_apb_pready`` and ``irq_o`` are low.
An APB access that is started during this time waits for PREADY. If its access
phase is under way when the internal reset is released, PREADY is low in the
first cycle after the release (the wait state) and high in the second.

A reset clears the following:

* every register to its reset value, including CTRL.ENABLE, the staging
  parameters, IRQ_STATUS and every counter and statistic,
* every pixel in flight, every open view and the record FIFO, and the
  compressor's partial beat and codes,
* the loader, its outstanding bursts and any held START request,
* the commit state, both epoch records, the active epoch (back to 0) and
  STATUS.CALIBRATED,
* the valid bits and degree tags of every coefficient group,
* the view sequence history, so the first header after reset never marks
  SEQ_GAP.

Memory contents (table copies and coefficient banks) are not cleared. They are
never read before they are rewritten, because the first commit after reset
must load every table and every group that its map references.

An APB access that starts in the first cycle after the internal reset is
released completes normally with its one wait state, and a read sees reset
values. ``s_axis_tready`` stays low until a calibration set has been committed
and CTRL.ENABLE is set.

The AXI read fabric must be reset together with the block, as AXI4 shares
ARESETn between master and slave. No read beat from before a reset can then
arrive after it.

Input stream
------------

Beats
~~~~~

A beat with TUSER = 1 is a header. At BINS 4 and above the header is one beat
with the view number in tdata[31:0] and the flux count in tdata[63:32]. Below
BINS 4 the header takes two beats: the TUSER beat carries the view number in
tdata[31:0] and the next beat, which must have TUSER = 0, carries the flux
count in tdata[31:0]. Other bits of a header beat are ignored.

A pixel beat has TUSER = 0 and carries the unsigned 16-bit count of bin b at
[16b+15:16b].

``s_axis_tready`` is high only when CTRL.ENABLE = 1, STATUS.CALIBRATED = 1 and
the ingress can take the beat. Nothing is lost while it is low. A header beat
is further held while the view before it is being padded, while that view
waits for room in the record FIFO, and while STATUS.HOLD is set.

Views
~~~~~

PIXELS_PER_VIEW and ROW_PIXELS are sampled when a header is accepted and hold
for that view. Below BINS 4 they are sampled with the TUSER beat. VIEW_CLOSE_TIMEOUT is compared with its current register value.

A view is open from the acceptance of its header until it is closed. It is
closed by the acceptance of the next header, or after VIEW_CLOSE_TIMEOUT
consecutive cycles in which ``s_axis_tvalid`` is low. The idle count restarts
on every cycle with TVALID high, whether or not the beat is accepted, so a view
that the block itself stalls (output backpressure, ENABLE clear) is never
closed early.

Every view yields exactly PPV pixel beats and then one trailer, in order,
or, with 2x2 binning in effect, exactly one beat a block and then the
trailer (see 2x2 binning).
Pixel beats are handled as follows:

* Pixel beats 0 to PPV - 1 of an open view are accepted pixels. The pixel
  index is the arrival order within the view.
* A pixel beat that arrives after PPV pixels, while the view is still open, is
  a cut beat. It is accepted on the link and dropped, CUT_COUNT is
  incremented, and the view is marked OVERLONG.
* A pixel beat that arrives while no view is open is an orphan. It is accepted
  and dropped, ORPHAN_COUNT is incremented and the ORPHAN interrupt event is
  raised.

A short view is padded. If a header beat is presented (TVALID and TUSER high,
with CTRL.ENABLE and STATUS.CALIBRATED set) before PPV pixels have been
accepted, the header is held with TREADY low while the ingress emits pad
pixels, one a cycle as the pipeline takes them, up to PPV. The view is then
marked TRUNCATED and closed, and the header is accepted. Padding starts even
while STATUS.HOLD holds the header. A timeout close of a short view pads it
in the same way and marks it TRUNCATED. A pad pixel has zero counts and the
PADDED flag.

The pixel column counts from 0 at each view and wraps at ROW_PIXELS. A pixel
is at a row end when its column is ROW_PIXELS - 1 or when it is the last
pixel of its view.

Header rules:

* A view number other than the previous one plus 1 (mod 2^32) marks SEQ_GAP,
  increments GAP_COUNT and raises the SEQ_GAP event. The first header after
  reset is exempt. The previous view number is that of the previous accepted
  header, aborted two-beat headers included.
* A flux count of 0 marks FLUX_FAULT and is used as 1.
* Below BINS 4, if the beat after the TUSER beat also has TUSER = 1, the
  pending header is ended. Its view is opened with FLUX_FAULT, padded in full
  (every pixel a pad) and closed with TRUNCATED and FLUX_FAULT. The second
  TUSER beat is then the first beat of the next header, and it is held while
  the pads are emitted.
* Below BINS 4, if the flux beat has not arrived after VIEW_CLOSE_TIMEOUT
  consecutive cycles with TVALID low, the pending header is ended in the same
  way.
* VIEW_COUNT counts accepted headers, aborted two-beat headers included.

The SEQ_GAP event is raised when the header is accepted. The FLUX_FAULT event
is raised when the flux is known: with the header beat, with the flux beat
below BINS 4, or when a two-beat header is ended.

View active
~~~~~~~~~~~

A view is active from the cycle its header beat (the TUSER beat below BINS 4)
is accepted until the cycle its last pixel or pad is handed to the count-rate
stage, that cycle included. A view that has all its PPV pixels but has not yet been closed is open
but no longer active. STATUS.VIEW_ACTIVE shows this state. A commit takes
effect at once only while no view is active (see Calibration).

View record
~~~~~~~~~~~

When a view closes, its record is pushed into a four-entry FIFO towards the
output. The packer pops the head record when it loads the view's trailer into
its output register, so the entry is free while the trailer waits on m_axis,
and up to five records can be held. The record holds the view number, the received count and the summary
bits TRUNCATED, OVERLONG, SEQ_GAP, FLUX_FAULT and NEW_CALIBRATION. The received
count is the number of pixel beats accepted in the view, cut beats included,
saturated at 0xFFFF. The flux beat of a two-beat header is part of the header
and is not counted. A header that would close a view is held until the FIFO has
room. A timeout close takes effect when the timeout expires, and only the push
of the view's record, after any pads, waits for room. A pixel beat that arrives
during those pads or that wait finds no view open and is an orphan, not a cut
beat.

TRUNCATED and OVERLONG events and TRUNC_COUNT are raised at the edge at which
the view's record is pushed, after its pads, whether a header or the timeout
closed it.

Output stream
-------------

Output beats are in input order. A view's trailer follows its last pixel beat
and is sent only after the view is closed, so it waits for the next header or
for the idle timeout. Backpressure on ``m_axis_tready`` may be held for any
time, and nothing is lost or reordered.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - beat
     - TLAST
     - TDATA
   * - pixel
     - 0
     - material m at [16m+15:16m] (signed), flags at
       [16*MATERIALS+7:16*MATERIALS], other bits 0
   * - trailer
     - 1
     - view number [31:0], received count [47:32], summary [55:48], other
       bits 0

==========  ==============  ===========  =============================
flag bit    pixel flag      summary bit  view summary
==========  ==============  ===========  =============================
0           STARVED         0            TRUNCATED
1           SATURATED       1            OVERLONG
2           REPLACED        2            SEQ_GAP
3           UNREPLACEABLE   3            FLUX_FAULT
4           RANGE           4            NEW_CALIBRATION
5           PADDED          5            PIXEL_FLAGS
6           CLIPPED         6            ROW_WIDE
7           zero            7            COMPRESSED
==========  ==============  ===========  =============================

NEW_CALIBRATION marks the first view whose header sampled a newly committed
set. ROW_WIDE marks a view whose epoch has charge sharing or binning on but
whose ROW_PIXELS is above ROW_MAX, so that the view ran with both off (see
Run-time modes). PIXEL_FLAGS is set when some pixel beat of the view had a flag in the
mask 0x5F (every flag but PADDED). COMPRESSED marks a view sent as a
compressed bitstream (see Sinogram compression), in which case the view's
data beats take the place of its pixel beats.

A pad pixel beat has every material 0 and flags exactly 0x20. No stage sets
another flag on a pad, and a pad is never replaced, never a replacement
candidate and never clipped.

Sinogram compression
~~~~~~~~~~~~~~~~~~~~

With sinogram compression in effect, the pixel beats of a view are replaced
by a lossless bitstream on the same port, so the slip ring carries fewer
bits. Compression is in effect for every view whose epoch has MODES.COMPRESS
set, whatever its other modes and its ROW_PIXELS. The trailer still follows
as a plain beat. A view without compression is sent exactly as described
above. The compressor sits between the packer and ``m_axis`` and reads
neither PIXELS_PER_VIEW nor ROW_PIXELS. It takes the mode from the epoch of
a view's first beat and keeps it for the view.

The stream of a view is a sequence of bits, numbered from 0. Bit s is TDATA
bit s mod W of data beat floor(s / W), where W is the TDATA width (56 at the
default build), so every TDATA bit carries stream bits. Each code is placed
at the next free stream bits, its bit 0 first. Every view starts on a beat
boundary and can be decoded from its own beats alone.

Each pixel gives MATERIALS material codes, in material order, and then one
flags code. The values coded are those of the plain beat that the view would
give without compression, so a pad is coded with its zero materials and
flags 0x20.

**Prediction.** Rows are those of the output geometry: a new row starts after
each pixel at a row end (see Views), or after each block at the end of a
block row with binning in effect, and the last row of a view may be short.
Material m of a pixel x_m (signed 16 bits) is predicted by p_m:

* the view's first pixel: p_m = 0,
* the first pixel of any other row: p_m is x_m of the first pixel of the row
  before,
* any other pixel: p_m is x_m of the pixel before.

**Mapping.** The residual e = (x_m - p_m) mod 2^16 is read as a signed 16-bit
value and mapped to u = 2e for e >= 0 and u = -2e - 1 for e < 0, so u lies in
0 to 65,535.

**Rice code.** With the material's parameter k, q = u >> k. When q < QLIMIT
(QLIMIT = 8), the code is q one bits, a zero bit, and then the k low bits of
u, bit 0 first. Its length is q + 1 + k. Otherwise the code is an escape:
QLIMIT one bits and then the 16 bits of u, bit 0 first, 24 bits in all. A
material code is therefore 1 to 24 bits long.

**Flags code.** A pixel whose flags are all zero gives a single zero bit.
Otherwise the code is a one bit followed by flag bits 0 to 6, 8 bits in all.

**Adaptation.** Each material has a running sum A, unsigned 20 bits, and its
parameter k. At the first pixel of a view, A = 256 for every material, which
gives k = 4. After each code of material m,

.. code-block:: text

   A = A + u - (A >> 4)

and the next code of that material uses k = the position of the leading one
of A >> 4, or 0 when A >> 4 is 0, limited to 15. The sum cannot overflow:
A stays at or below max(256, 1,048,560), because A - (A >> 4) + 65,535 <=
1,048,560 for every A <= 1,048,560, and the limit of 15 is never reached
before A >> 4 is 2^15. The flags code has no parameter. The rule depends on
the values alone, so the stream does not depend on timing.

**View field.** The last data beat of a compressed view carries a 32-bit view
field in TDATA[W-1:W-32]. Its low half, TDATA[W-17:W-32], is the view's
output pixel count (the number of pixel beats that the view gives without
compression) and its high half, TDATA[W-1:W-16], is the number of pixels in
the view's first row. A decoder reads the field first and then knows where
every row starts and where the codes end. Let B be the number of code bits of
the view and r = B mod W:

* When r > 0 and W - r >= 32, the field goes into the beat that holds the
  last code, and the bits between the last code and the field are zero.
* Otherwise (r = 0, or fewer than 32 bits free) the beat with the last code
  is completed with zero bits, and one more beat carries the field with
  zeros below it.

A view therefore has ceil((B + 32) / W) data beats, and then its trailer. The
trailer has its usual layout (see the beat table) with summary bit 7,
COMPRESSED, set. A view without compression has COMPRESSED clear.

**Bounds.** A pixel takes at most 24 * MATERIALS + 8 code bits. At the default
build that is 80 bits, so a view of 4,096 pixels has at most
ceil((4,096 * 80 + 32) / 56) = 5,852 data beats against its 4,096 plain pixel
beats. At MATERIALS 8 (W = 136) a pixel takes at most 200 bits and a view of
4,096 pixels at most 6,024 data beats. These are upper bounds, and a long
view stays well below them. An escape needs u >= 8 * 2^k, and every escape
raises A and so k, so escapes cannot follow each other for long. Full-range
random values give about 50 bits a pixel at the default build.

**Worked example.** Default build (W = 56), a view of three pixels with
ROW_PIXELS 2, so pixels 0 and 1 form the first row and pixel 2 the second.

===== ===== ==== ==== ==== === ==== == ======================== =====
pixel code  x    p    e    u   A    k  bits, first bit at left  length
===== ===== ==== ==== ==== === ==== == ======================== =====
0     m0    100  0    100  200 256  4  111111110001001100000000 24
0     m1    -20  0    -20  39  256  4  1101110                  7
0     m2    5    0    5    10  256  4  00101                    5
0     flags 0x00                       0                        1
1     m0    104  100  4    8   440  4  00001                    5
1     m1    -20  -20  0    0   279  4  00000                    5
1     m2    3    5    -2   3   250  3  0110                     4
1     flags 0x04                       10010000                 8
2     m0    98   100  -2   3   421  4  01100                    5
2     m1    -18  -20  2    4   262  4  00010                    5
2     m2    5    5    0    0   238  3  0000                     4
2     flags 0x00                       0                        1
===== ===== ==== ==== ==== === ==== == ======================== =====

The first code of material 0 is an escape (q = 200 >> 4 = 12). Pixel 2 starts
a row and is predicted from pixel 0. The view has B = 74 code bits, so the
second beat holds 18 code bits and 38 free bits, and the field
{first row 2, pixels 3} = 0x00020003 goes into its top 32 bits. The view
gives the data beats 0x4B020A3B00C8FF and 0x00020003000830, and then its
trailer with summary bit 7 set.

**Decoding.** Decoding the data beats of a view gives exactly the plain pixel
beats that the view would give without compression, for every view the block
emits: truncated, overlong, idle-closed, binned and ROW_WIDE views included.

**Length registers.** At the handshake of each compressed view's trailer on
``m_axis``, COMPRESS_VIEW takes the view number and COMPRESS_LENGTH takes B
(see Compression status).

Mode changes and order
~~~~~~~~~~~~~~~~~~~~~~

Views leave in order whatever their modes. The compressor takes a view's mode
at the view's first beat from the packer, from the epoch that the view
sampled at its header, so a commit never changes the mode of a view in
flight. The first beat of a view is taken only after the trailer of the view
before has been taken, so a view without compression never overtakes the
compressed view before it, and back-to-back views may alternate modes under
any backpressure.

A reset clears the compressor with every other state. A partial beat and the
codes that it holds are dropped with the rest of the stream, and the first
view after the reset starts a new stream at its first beat.

Statistics and the output
~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics are taken from the plain beats at the compressor's input, so
flag counts, minima and maxima, and the STAT snapshot are those of the plain
stream whether or not the view is compressed, and STAT_SUMMARY bit 7 is
always 0. The compressor takes a view's trailer at the edge after which the
trailer is first offered on ``m_axis`` (TVALID and TLAST high), with the
mode on or off. The STAT snapshot is taken at that edge. It therefore comes
no later than the trailer's handshake, and a read whose first access cycle
is the cycle in which the trailer is first offered returns the new values.

PIXEL_COUNT counts the pixels sent. A pixel beat of a view without
compression is counted at the edge after which it is first offered on
``m_axis``. The pixels of a compressed view are counted together, by the
view's output pixel count, at the edge after which its trailer is first
offered. With no output stall each edge is one cycle ahead of the handshake
of the same beat.

Run-time modes
--------------

The modes of the later work are enabled by the MODES staging parameter, so a
mode changes only at a commit, between views. Every mode is off after reset,
and with every mode off the block computes and emits exactly what it does
without them. Five modes are built: charge-sharing compensation
(MODES.CHARGE_SHARING), which runs in the neighbour unit and the log unit,
spectral pile-up correction (MODES.PILEUP), which runs in the count-rate
corrector and reads the PILEUP table, 2x2 binning (MODES.BINNING), which
runs in the neighbour unit and the log unit and changes the output geometry,
air-drift tracking (MODES.DRIFT), which runs in the log unit (see
Air-drift tracking), and sinogram compression (MODES.COMPRESS), which runs
in the compressor after the packer (see Sinogram compression). Any
combination of them may be on. Pile-up correction is in effect for
every view whose epoch has PILEUP set. A commit that would enable a mode
whose table copy in the new epoch is not loaded, or that changes the binning
enable without loading AIR and MAP, is refused (see Tables that a mode
needs).

Charge sharing is in effect for a view when CHARGE_SHARING is set in the
view's epoch and the ROW_PIXELS value sampled at its header is at most
ROW_MAX, and binning likewise when BINNING is set. When CHARGE_SHARING or
BINNING is set and ROW_PIXELS is above ROW_MAX, the view runs with charge
sharing and binning off, its trailer carries ROW_WIDE, and
IRQ_STATUS.ROW_WIDE is set at the edge at which a view-number gap of the
same header would set SEQ_GAP. A view whose epoch has neither CHARGE_SHARING nor BINNING set never
reports ROW_WIDE.

The neighbour unit sits between the count-rate correction and the log unit.
Its behaviour is seen at the ports as follows:

* Pixels leave it in the order they arrived, whatever the modes of their
  views, so the output order stays the input order.
* With charge sharing in effect, pixel p at (r, c) is held until the last of
  its existing neighbours has reached the unit, and it is released no later
  than the arrival of pixel min(p + ROW_PIXELS + 1, PPV - 1). When the last
  pixel of a view (a pad included) reaches the unit, every pixel that it
  still holds for the view is released without waiting for the next view.
* Counted in cycles with the output ready, a released pixel leaves no later
  than 9 cycles after the arrival that released it, or 6 cycles after the
  pixel before it left if that is later. The 9 cycles are reached by the
  first pixel of a view of one row, and the 6 by a view of one pixel or one
  row that follows the flush of a view with charge sharing. With the output
  ready in every cycle, a flushed row otherwise leaves one pixel every 2
  cycles, and 4 across a row boundary.
* These delays are counted at the output of the neighbour window. The block
  formation after it (see 2x2 binning) passes a pixel of a view without
  binning through one more register, so at the input of the log unit the
  delay is 10 cycles and the gap stays 6. A pixel of a view with every mode
  off reaches the log unit 3 cycles after it reaches an empty neighbour
  unit, with the output ready.
* The first row of the next view is accepted while the last rows of a view
  are released. With the output not stalled, it waits only where a new
  pixel would overwrite a line-buffer entry that a held pixel still needs.
  The second row of the next view, and the last pixel of a next view of one
  row, wait until every pixel of the view before has been released.
* A pixel of a view with charge sharing off passes with a short fixed delay
  when the unit holds no pixel. Otherwise it waits behind the held pixels of
  the view before, so a mode change between views never lets a view
  overtake the one before it.
* Held pixels are in flight, so a list waits for them as for any other pixel,
  and a reset discards them with every other pixel in flight.
* With binning in effect the release rules above apply to the physical
  pixels, which then enter the block formation. A block leaves once its
  last member that is a pixel of the view has arrived, and the blocks of
  the last block row that have no member left to arrive leave after the
  view's last pixel, without waiting for the next view. Blocks and pixels
  leave in the order of their views whatever the modes, and the first pixel
  of the next view is taken only after every block of the view before has
  been formed.

The line buffers are never cleared. A buffer entry is read only after a pixel
of the same view has written it.

Arithmetic
----------

Every step below is bit exact. A pixel uses the tables and parameters of the
epoch that its view sampled at its header.

Count-rate correction
~~~~~~~~~~~~~~~~~~~~~

The rate table has 32 segments, each with coefficients g0, g1 and g2 (signed
24 bits, Q4.20, that is value / 2^20). For each pixel:

#. total = the sum of the BINS raw counts (up to 19 bits).
#. seg = total >> RATE_SHIFT. If seg > 31, then seg = 31 and
   dx = 2^RATE_SHIFT - 1, else dx = total mod 2^RATE_SHIFT. The clamp keeps
   the gain at the end of the table instead of wrapping into segment 31.
#. dxf = dx << (16 - RATE_SHIFT), unsigned Q0.16.
#. t1 = sat24(g1 + rnd(g2 * dxf, 16)).
#. gain = sat24(g0 + rnd(t1 * dxf, 16)), Q4.20.
#. For each bin, with n_b the raw count, r_b = n_b when pile-up correction
   is off. When it is on, r_b is the pile-up corrected count of Pile-up
   correction below.
#. For each bin, corrected = usat20(rnd(gain * r_b, 20)).

Every product is signed 24 bits by an unsigned 16-bit value zero-extended to
17 bits. A bin is starved when its raw count is below STARVE_MIN or its
corrected count is 0. A bin is saturated when its raw count is at or above
SAT_LEVEL, or when pile-up correction clamped r_b at the top. The pixel flags
STARVED and SATURATED are the OR over its bins, and a pad carries neither.

Pile-up correction
~~~~~~~~~~~~~~~~~~

Pile-up moves counts from a bin into the bin above it, at a fraction that
grows with the count rate. The PILEUP table holds, for each of the 32 rate
segments and each bin b from 1 to BINS - 1, two coefficients p0_b and p1_b
(signed 24 bits, Q1.23, that is value / 2^23). With seg and dxf of the
count-rate correction of the same pixel, and n_b the raw counts:

#. k_b = sat24(p0_b + rnd(p1_b * dxf, 16)) for b = 1 to BINS - 1, signed
   Q1.23, the spill fraction of bin b - 1 into bin b.
#. s_b = rnd(k_b * n_(b-1), 23) for b = 1 to BINS - 1, the spill, signed.
   s_0 = s_BINS = 0.
#. r_b = usat16(n_b - s_b + s_(b+1)) for every bin. A sum above 65,535 is
   clamped at the top and marks the bin saturated. A sum below 0 gives 0, so
   the bin's corrected count is 0 and the bin is starved.

Every spill is computed from the raw counts, whatever the flags of the bins.
A raw bin that is starved or saturated gives and takes spills like any other
bin and keeps its flag. Since abs(k_b) <= 1, abs(s_b) < 2^16 and the sum before the
clamp lies in (-2^17, 2^18) when spills of either sign meet. Pads have zero
counts, so their spills are 0.

Charge-sharing compensation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Charge sharing moves counts from a pixel into its neighbours. The
compensation adds back a fraction of the difference between a pixel and its
3x3 neighbourhood. It applies to the views for which charge sharing is in
effect (see Run-time modes). For the other views t_b = m_b, so the block
computes exactly what it computes without the mode.

A view is a frame of ROW_PIXELS columns. Pixel p of a view sits at row
r = p div ROW_PIXELS and column c = p mod ROW_PIXELS. For a neighbour offset
(dr, dc) with dr, dc in {-1, 0, 1}, the neighbour position q = p +
dr * ROW_PIXELS + dc exists when 0 <= c + dc < ROW_PIXELS, r + dr >= 0 and
q < PPV. Pads count as pixels of the view, so every position below PPV
exists. For each bin b, with m_b the corrected count of the count-rate
correction (20 bits):

* n_q,b = m_q,b for an existing neighbour q that is neither bad (BAD table of
  the view's epoch) nor a pad, and n_q,b = m_p,b otherwise.
* E_b = the sum of n over the four edge neighbours (0, -1), (0, 1), (-1, 0)
  and (1, 0), and C_b = the sum over the four corners.
* De_b = E_b - 4 * m_p,b and Dc_b = C_b - 4 * m_p,b, signed, each within
  (-2^22, 2^22).
* If p is bad or a pad, t_b = m_p,b. Otherwise
  t_b = usat22(m_p,b + rnd(KE_b * De_b + KC_b * Dc_b, 15)).

KE_b and KC_b are the EDGE_GAIN and CORNER_GAIN of bin b in the view's epoch,
signed 16 bits in Q1.15 (value / 2^15, from -1 to 1 - 2^-15). The products
are exact and the sum of the two is rounded once.

A bin is starved when the count-rate correction starved it (raw count below
STARVE_MIN or m_b = 0) or when t_b = 0, and a pad has no starved flag as
before. t_b replaces the corrected count as
the log input in Normalization and clamps. Flat regions, frame edges and
bad or padded neighbours give De_b = Dc_b = 0 and so t_b = m_b.

2x2 binning
~~~~~~~~~~~

With binning in effect for a view (see Run-time modes), the block sums
every 2 x 2 group of physical pixels into one output pixel, a block. The
view is a frame of W = ROW_PIXELS columns and H = ceil(PPV / W) rows, and
position (r, c) of the frame is p = r * W + c. A position with p < PPV is a
pixel of the view (an accepted pixel or a pad), and a position with
p >= PPV, which only the last row can have, is past the view.

The frame is cut into BH = ceil(H / 2) block rows of BW = ceil(W / 2)
blocks. Block (R, C) covers the positions (2R + i, 2C + j) with i and j in
{0, 1}. A position with 2C + j >= W (past the row end, for odd W) or
2R + i >= H (below the last row, for odd H) is outside and is no member of
the block, so every frame position falls into exactly one block. The block
index is k = R * BW + C, and the view yields exactly BW * BH pixel beats,
block 0 first, whatever its input length. The trailer's received count
stays the count of physical beats (see View record).

A member of a block is one of its frame positions. A member is good when it
is a pixel of the view, is not a pad and is not bad (bit p of the BAD table
of the view's epoch). A member past the view counts as padded, like a pad.
With n the number of good members (0 to 4), and for each bin b, the block
sums over its good members q:

* M_b = the sum of m_q,b, the corrected counts of the count-rate
  correction. M_b < 2^22.
* DE_b = the sum of De_q,b and DC_b = the sum of Dc_q,b, the differences of
  each member's own 3x3 window (Charge-sharing compensation) when charge
  sharing is in effect for the view, and 0 otherwise. Each lies in
  (-2^24, 2^24), so it fits 25 bits signed.

A block with n = 0 has all three sums 0.

The log input of bin b of a block with n >= 1 is
t_b = usat24(M_b + rnd(KE_b * DE_b + KC_b * DC_b, 15)) with charge sharing
in effect and t_b = M_b otherwise, with the products exact and the sum
rounded once as for a pixel. Its logarithm is corrected for the missing
members, so that such a block keeps the scale of a full one:
L'(t_b) = L(t_b) + S[n], where S[n] = round(ln(4 / n) * 2^20), rounding half
up on the exact value.

===  ============  ==============
n    S[n]          value
===  ============  ==============
1    1,453,635     ln 4 (= E[2])
2    726,817       ln 2 (= E[1])
3    301,657       ln(4 / 3)
4    0             0
===  ============  ==============

L'(t_b) replaces L(t_b) in Normalization and clamps, and the AIR reference is
that of block k.

Bin b of a block with n >= 1 is starved when the count-rate correction
starved bin b of every good member, or when t_b = 0. The block is SATURATED
when some good member is SATURATED. Its flags are then set as follows:

* n = 4: no flag from the binning.
* n = 1 to 3: REPLACED, because some members are missing.
* n = 0, and every member padded (pads and positions past the view): the
  block is PADDED, with flags exactly 0x20 and every material 0, as for a
  pad.
* n = 0 otherwise: the block is bad. Every x_b is 0xFFFF and neither STARVED
  nor SATURATED is set. The replacer then treats it as a bad pixel.

Bad-pixel replacement, the range check, the group lookup and the output run
on the blocks as on pixels, in the output geometry: block k is at a row end
when C = BW - 1, its neighbours in the block row are blocks k - 1 and
k + 1, the AIR reference and the MAP entry are those of index k, and a
PADDED block is never a candidate. A block that binning flagged REPLACED is
good and may be a candidate. The BAD table is read by the physical index p
of each member. Statistics and PIXEL_COUNT count the block beats.

In-flight accounting follows the blocks. When a block is formed, its
epoch's in-flight count changes by 1 minus the number of pixels that it
absorbs. A block absorbs its members that are pixels of the view, with one
exception. When the view's last block has no such member, the view owes
blocks formed only from positions past it (up to ROW_MAX / 2 - 1 of them),
and its last pixel is absorbed by the last block instead of the block that
holds it. The epoch then keeps at least one count from the view's last
pixel until its last block is formed, whatever the latency of the stages
after the block formation, and a list that waits for the epoch to drain
also waits for those blocks. Every count returns to zero once the
compressor has taken the view's last beat.

Worked example, BINS 2, W = 3, PPV = 7 (frame of three rows, the last one
holding pixel 6 and two positions past the view), no charge sharing and no
bad pixel. The frame has BW = 2, BH = 2 and four blocks:

=====  ===================  ================  ===  ==================
block  members (p)          good members      n    flags
=====  ===================  ================  ===  ==================
0      0, 1, 3, 4           0, 1, 3, 4        4    none
1      2, 5 (and two        2, 5              2    REPLACED
       outside)
2      6, 7 (7 past the     6                 1    REPLACED
       view)
3      8 (past the view)    none              0    PADDED, 0x20
=====  ===================  ================  ===  ==================

Block 1 has S[2] = 726,817 added to the log of its sums and block 2 has
S[1] = 1,453,635. Block 3 is a pad beat. The view yields four beats and a
trailer whose received count is 7. Block 3 has no pixel of the view, so it
absorbs pixel 6, and the in-flight count changes by -3, -1, +1 and 0 as
the four blocks are formed.

Logarithm
~~~~~~~~~

L(n) is the natural log of an unsigned n, 1 <= n < 2^32, as unsigned Q5.20
(25 bits):

#. e = floor(log2 n), from a leading-zero count.
#. m = n << (31 - e), 32 bits with bit 31 set.
#. i = m[30:23] (8 bits) and r = m[22:7] (16 bits).
#. L(n) = E[e] + T[i] + rnd(D[i] * r, 16).

The constant tables are:

* T[i] = round(ln(1 + i / 256) * 2^20) for i = 0 to 256, rounding half up on
  the exact value, and D[i] = T[i+1] - T[i]. The hardware table holds
  (T[i], D[i]) for i = 0 to 255. D ranges from 2,050 to 4,088.
* E[e] = round(e * ln 2 * 2^20) for e = 0 to 31. The exponent term is a table
  lookup, not a multiply.

The tables are written by a committed Python generator into a SystemVerilog
constant-table file.

The Q4.12 value rnd(L(n), 8) is within 1 LSB of round(ln(n) * 4096) for every
n from 1 to 2^20 - 1. The reference model is checked on all of them and the
RTL on a fixed-seed sample of 20,000 plus edge values.

Normalization and clamps
~~~~~~~~~~~~~~~~~~~~~~~~

Each view has a flux norm N = L(max(flux, 1)) - L(FLUX_REF), signed Q5.20. It
is computed on the view's first pixel before its first bin and takes two log
cycles. For each bin b:

* v = (air_b << 8) - L(t_b) + N, signed with 20 fraction bits, where
  air_b is the pixel's air reference in unsigned Q4.12 (ln I0) and t_b is the
  log input of Charge-sharing compensation (the corrected count when charge
  sharing is not in effect).
* x_b = usat16(rnd(v, 8)), the line integral in unsigned Q4.12.
* A starved bin is forced to x_b = 0xFFFF. A bin with t_b = 0 is always
  starved, so L(0) is never used.
* A saturated bin keeps its computed value and only carries the flag.

The flux norm is added. The measured count scales with the tube flux
(I = I0 * (flux / FLUX_REF) * exp(-x)), so adding ln(flux / FLUX_REF)
removes the drift that the flux monitor sees. With drift tracking in effect
the drift offset is subtracted from v before the rounding (see Air-drift
tracking).

Air-drift tracking
~~~~~~~~~~~~~~~~~~

The air level that a pixel sees drifts slowly during a scan, for instance as
the tube and the detector warm, and the flux monitor does not see all of it.
With drift tracking in effect, the first and last columns of every row are
reference columns that see only air. Their line integrals should be 0, so the
block keeps a running estimate per bin of the level they show and subtracts
it from every pixel of the following views. Drift tracking is in effect for
every view whose epoch has MODES.DRIFT set, whatever its ROW_PIXELS. A view
with ROW_WIDE runs without binning, and drift tracking then uses its pixel
geometry.

Reference pixels are counted in the output geometry. Without binning a pixel
p sits at column c = p mod W of a row of W = ROW_PIXELS pixels. With binning
block k sits at column C of a block row of BW blocks (see 2x2 binning), and
c and W stand for C and BW below. With DL = DRIFT.LEFT and DR = DRIFT.RIGHT
of the view's epoch, a pixel is a reference pixel when c < DL or
c >= W - DR. A column that both rules name is counted once. When W <= DL + DR
every column is a reference column, and with DL = DR = 0 there is none. The
last row of a view uses the same columns, so a short last row may end before
its right reference columns.

A reference pixel updates the estimates when it is none of the following:

* bad (its BAD bit; with binning, a block without a good member),
* PADDED (pads, and blocks whose members are all padded or past the view),
* SATURATED,
* a block with fewer than four good members (a block that binning flags
  REPLACED, including the partial blocks of an odd W or H).

The rule is per pixel for these, and per bin for starvation. Bin b of an
updating pixel updates d_b only when the bin is not starved (its x_b is forced
to 0xFFFF). The other bins of the same pixel still update. Cut and orphan
beats never reach the unit.

The value that bin b of a reference pixel hands over is v_b of Normalization
and clamps, the signed level with 20 fraction bits before the drift offset,
the rounding and the clamp. Every v lies in (-2^26, 2^26), because the air
reference is below 2^24 after its shift, L and L' are below 2^25 and the flux
norm lies in (-2^25, 2^25).

Each bin has an estimate d_b, signed 43 bits with 36 fraction bits (v scaled
by 2^16). An updating bin changes it to

.. code-block:: text

   d_b = d_b + (((v_b << 16) - d_b) >>> DRIFT.SHIFT)

where >>> is an arithmetic shift right, that is, floor division by
2^DRIFT.SHIFT. The difference is exact (44 bits) before the shift. Updates are
applied in the order in which pixels leave the log unit, which is the output
order, and the bins of a pixel in increasing order.

The estimate cannot overflow. Let e = (v_b << 16) - d_b. For e >= 0,
0 <= floor(e / 2^s) <= e, and for e < 0, e <= floor(e / 2^s) <= 0, so the new
estimate lies between the old one and v_b << 16. Both lie in (-2^42, 2^42),
because every v does and the estimate starts at 0, so the new one does too.
With DRIFT.SHIFT = 0 the estimate becomes v_b << 16 exactly.

Each bin also has an offset o_b. With drift tracking in effect for a view, the
line integral of
Normalization and clamps becomes

.. code-block:: text

   x_b = usat16(rnd(v_b - o_b, 8))

and a starved bin is still forced to 0xFFFF. v_b - o_b lies in (-2^27, 2^27).
A view without drift tracking computes x_b from v_b alone, exactly as before.

The first pixel of every view performs two steps at the offset-subtract
stage, before its own bins update anything:

#. Clear. If the view clears, every d_b is set to 0.
#. Copy. If drift tracking is in effect for the view, o_b = d_b >>> 16 for
   every bin (signed 27 bits with 20 fraction bits, rounded down).

A view clears when at least one commit whose list loaded an AIR table took
effect after the header of the view before it was accepted, up to and
including the edge at which its own header is accepted (a commit at that
edge applies to the view). This holds whether or not drift tracking is in
effect for the view, because the estimates describe the AIR table they were
measured against. A quiesced list counts like any other list.

The first pixel waits at that stage until every update of every pixel before
it has been applied. A view therefore uses the estimates after every
reference pixel of every view before it, since the last clear, whatever the
timing, the queues and the edge at which a commit met the pipeline. Its
offsets stay fixed for the whole view, including its own reference pixels.
The other pixels of a view never wait.

Reset clears every estimate and offset. A view without drift tracking
neither updates nor copies, and leaves the estimates (unless it clears) and
the offsets as they were. When drift tracking is turned on again, the first
view with it in effect copies the estimates that were kept, or 0 after a
clear.

Truncated, overlong and idle-closed views follow the rules above: pads never
update, and cut beats are not pixels. A view with FLUX_FAULT updates with the
v_b computed from its flux norm of max(flux, 1).

Worked example, bin 0, DRIFT.SHIFT = 2, estimate 0. A reference pixel with
v_0 = 40,960 (160 LSB of Q4.12) sets d_0 = (40,960 << 16) >>> 2 =
671,088,640. The next view copies o_0 = 671,088,640 >>> 16 = 10,240, and a
pixel of it with v_0 = 1,000,000 gets x_0 = rnd(989,760, 8) = 3,866 in place
of 3,906. A reference pixel with v_0 = -1 and the estimate at 0 gives
d_0 = -65,536 >>> 2 = -16,384 and o_0 = -1.

The offsets and estimates are read through DRIFT_OFFSET[b] and
DRIFT_ESTIMATE[b] (see Drift status). Drift tracking needs no table, adds no
multiplier and uses no line buffer.

Bad-pixel replacement
~~~~~~~~~~~~~~~~~~~~~

A pixel p is bad when bit p of the BAD table of its epoch is set, p being its
index in the view. With binning in effect the rules apply to blocks (see 2x2
binning). Its candidates are:

* left, the last earlier pixel of the same row and view that is good and not
  PADDED, at any distance,
* right, pixel p + 1, if p is not at a row end and p + 1 is good and not
  PADDED.

With both candidates each bin is replaced by (left + right + 1) >> 1, and with
one candidate by that candidate's value. The pixel then gets REPLACED. With no
candidate the pixel keeps its values and gets UNREPLACEABLE. Candidates always
supply their own values as they left the log stage, never replaced ones. For
two adjacent bad pixels p and p + 1, pixel p takes the left value alone and
p + 1 takes the mean of the left value and pixel p + 2. A replaced pixel keeps
its other flags. A row-end pixel is released without waiting for the next
pixel, and the last pixel of a view never waits for the next view.

Range check and group
~~~~~~~~~~~~~~~~~~~~~

A pixel with any x_b > X_MAX gets RANGE, where x_b are the values after
bad-pixel replacement. A starved bin (0xFFFF) therefore sets RANGE whenever
X_MAX is below 0xFFFF. The pixel's calibration group is
MAP[p] of its epoch, p being its index in the output geometry (the block
index with binning), and its degree d is the epoch's degree.

Polynomial
~~~~~~~~~~

Each material is a full polynomial of degree d in the normalized inputs
u_b = x_b / 2^16, that is, x_b read as an unsigned Q0.16 fraction. Because
every u_b is below 1, no rounding error grows on its way to the result, and the
calibration fit produces coefficients for u.

The polynomial is evaluated in nested Horner form over the monomial tree. A
node is a sorted tuple (v1 <= ... <= vk) of bin indices with 0 <= k <= d,
standing for the monomial u_v1 * ... * u_vk. The children of a node append an
index j >= vk (any j >= 0 for the root), j < BINS, and exist only while
k < d. A node's value is its coefficient plus the sum over its children of
u_j times the child's value, and the root's value is the polynomial.

The slot order is the post-order of this tree with children in increasing j,
each node after its children. It gives the post-order index p = 0 to
TERMS(d) - 1, and the root is last. Slot s = G * p + m holds the coefficient
of material m for node p. Slots with m >= MATERIALS are idle: their
coefficients are loaded and ignored.

Each material m has a stack S[m][1..d] of signed 32-bit partial sums, zero at
the start of each pixel, and S[m][d+1] reads as 0. A node at depth k >= 1
whose last index is j, with coefficient c, is evaluated in three steps:

#. a = sat24(S[m][k+1] + c). RANGE if the saturation changed the value.
#. prod = a * x_j, signed 24 bits by x_j zero-extended to 17 bits.
#. S[m][k] = sat32(S[m][k] + rnd(prod, 16)), RANGE if saturated, and
   S[m][k+1] = 0.

The root is evaluated without a multiply, since 1.0 does not fit the input
format: result[m] = sat32(S[m][1] + c), RANGE if saturated, and S[m][1] = 0.

Worked example at BINS 2, degree 2, material 0 (G = 3), with x0 = 0x3000
(3.0) and x1 = 0xC800 (12.5):

===  =======  ====  ===========  ==========  ==========  =================
p    node     slot  c            a           rnd(prod)   stack after
===  =======  ====  ===========  ==========  ==========  =================
0    (0,0)    0     -120,000     -120,000    -22,500     S1 0, S2 -22,500
1    (0,1)    3     250,000      250,000     195,313     S1 0, S2 172,813
2    (0)      6     1,500,000    1,672,813   313,652     S1 313,652, S2 0
3    (1,1)    9     40,000       40,000      31,250      S1 313,652, S2 31,250
4    (1)      12    -800,000     -768,750    -600,586    S1 -286,934, S2 0
5    ()       15    300,000      root        root        result 13,066
===  =======  ====  ===========  ==========  ==========  =================

The float64 value of the same polynomial is 13,066.406. With OUT_SHIFT 4 the
output is rnd(13,066, 4) = 817 against 816.650 exactly.

Output rounding
~~~~~~~~~~~~~~~

out[m] = sat16(rnd(result[m], OUT_SHIFT[m])) with OUT_SHIFT from 0 to 15.
CLIPPED is set when sat16 changed the value. A pad pixel outputs 0 for every
material.

Error bound
~~~~~~~~~~~

When nothing saturates, every non-root node adds one rounding of at most half
a result LSB, and that error is scaled by u < 1 on its way to the root. With
s = OUT_SHIFT[m] and F the float64 value of sum over v of c_v * prod(u) on the
same x:

.. code-block:: text

   abs(out[m] - F / 2^s) <= 0.5 + 0.5 * (TERMS(d) - 1) / 2^s

No saturation happens when the sum of abs(c) over the material's TERMS(d)
coefficients is at most 2^23 - TERMS(d) and F / 2^s lies inside the signed
16-bit range. Within that input range the bound is under 2 LSB whenever
2^s > (TERMS(d) - 1) / 3, which at the default build (TERMS 35) means
OUT_SHIFT >= 4.

Registers
---------

The register file is an APB4 slave with 32-bit words. Every access, read or
write, takes exactly one wait state:

* In the first cycle of the access phase (PSEL and PENABLE high) PREADY is
  low.
* In the second cycle PREADY is high and the transfer completes. PRDATA and
  PSLVERR are valid in this completing cycle.

A write takes effect exactly once, at the clock edge that ends its completing
cycle. This holds for write-one-to-clear bits and for LOAD_CTRL.START too. A
read returns the value that the register held in the first cycle of the
access phase, so a change made at the clock edge that ends that cycle is not
seen. The setup phase of the next transfer may directly follow a completing
cycle, and that transfer takes its own wait state.

PSTRB selects the bytes of a write, and the merged word is range-checked.
Bits outside the listed fields are ignored on write and read as 0. Write-only
bits read as 0. An access that ends with PSLVERR returns PRDATA 0.

Status bits, counters and IRQ_STATUS bits change at the clock edge after the
handshake or event that causes them, so a read whose first access cycle is the
cycle of that handshake still returns the old value. STATUS.VIEW_ACTIVE is the
exception. It reads 1 in the cycle in which the header is accepted. Four
orders between fields are fixed:

* STATUS.EPOCH and STATUS.CALIBRATED change at the commit edge, and
  IRQ_STATUS.COMMIT_DONE is set one edge later.
* LOAD_STATUS.ERROR and INDEX are written one edge before
  IRQ_STATUS.LOAD_ERROR is set.
* LOAD_STATUS.BUSY rises at the edge after the one that completes the START
  write.
* LOAD_STATUS.BUSY falls at the edge at which LOAD_DONE or LOAD_ERROR is set,
  unless another START is held.

PSLVERR is returned in the completing cycle, and the access then has no
effect, for an unmapped offset (read or write), for a write to a read-only
register, and for a write whose merged field value is out of range. Offsets
0x060 + 4m, 0x340 + 4m and 0x360 + 4m are unmapped for m >= MATERIALS, and
offsets 0x0A0 + 4b, 0x0C0 + 4b, 0x380 + 4b and 0x3A0 + 4b for b >= BINS.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x504D4401
     -
   * - 0x004
     - BUILD0
     - RO
     - build
     - BINS [7:0], MATERIALS [15:8], MAX_DEGREE [23:16], LANES [31:24]
   * - 0x008
     - BUILD1
     - RO
     - build
     - PIXELS_MAX [15:0], GROUPS [31:16]
   * - 0x00C
     - BUILD2
     - RO
     - build
     - ROW_MAX [15:0]
   * - 0x010
     - CTRL
     - RW
     - 0
     - ENABLE [0]
   * - 0x014
     - STATUS
     - RO
     - 0
     - CALIBRATED [0], EPOCH [1] (active epoch), VIEW_ACTIVE [2],
       IN_FLIGHT [3] (some pixel in flight), HOLD [4] (headers held for a
       quiesced list)
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - LOAD_DONE [0], LOAD_ERROR [1], COMMIT_DONE [2], TRUNCATED [3],
       OVERLONG [4], ORPHAN [5], SEQ_GAP [6], FLUX_FAULT [7], ROW_WIDE [8]
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x020
     - PIXELS_PER_VIEW
     - RW
     - PIXELS_MAX
     - [15:0], 1 to PIXELS_MAX
   * - 0x024
     - ROW_PIXELS
     - RW
     - 64
     - [15:0], 1 to PIXELS_MAX
   * - 0x028
     - VIEW_CLOSE_TIMEOUT
     - RW
     - 0x010000
     - [23:0], 1 to 2^24 - 1 cycles

Staging parameters
~~~~~~~~~~~~~~~~~~

The staging parameters are captured when a calibration list starts and take
effect at its commit.

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x040
     - DEGREE
     - RW
     - 1
     - [2:0], 1 to MAX_DEGREE
   * - 0x044
     - FLUX_REF
     - RW
     - 1
     - [31:0], 1 or more
   * - 0x048
     - STARVE_MIN
     - RW
     - 1
     - [15:0]
   * - 0x04C
     - SAT_LEVEL
     - RW
     - 0xFFFF
     - [15:0]
   * - 0x050
     - RATE_SHIFT
     - RW
     - 12
     - [4:0], 0 to 16
   * - 0x054
     - X_MAX
     - RW
     - 0xFFFF
     - [15:0]
   * - 0x058
     - MODES
     - RW
     - 0
     - CHARGE_SHARING [0], PILEUP [1], BINNING [2], DRIFT [3], COMPRESS [4]
   * - 0x05C
     - DRIFT
     - RW
     - 0
     - LEFT [3:0] and RIGHT [11:8], reference columns at the start and the
       end of each row, SHIFT [19:16], the update shift (each 0 to 15)
   * - 0x060 + 4m
     - OUT_SHIFT[m]
     - RW
     - 8
     - [3:0], one word per material m < MATERIALS
   * - 0x080
     - ACTIVE_DEGREE
     - RO
     - 0
     - [2:0], degree of the active epoch (0 before the first commit)
   * - 0x084
     - ACTIVE_MODES
     - RO
     - 0
     - MODES of the active epoch, same bits (0 before the first commit)
   * - 0x0A0 + 4b
     - EDGE_GAIN[b]
     - RW
     - 0
     - [15:0], KE of bin b, signed Q1.15, one word per bin b < BINS
   * - 0x0C0 + 4b
     - CORNER_GAIN[b]
     - RW
     - 0
     - [15:0], KC of bin b, signed Q1.15, one word per bin b < BINS

Calibration loader
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x100
     - DESC_BASE_LO
     - RW
     - 0
     - [31:0], descriptor list address, 32-byte aligned
   * - 0x104
     - DESC_BASE_HI
     - RW
     - 0
     - [31:0], bits at and above ADDR_W are not used and read back an
       unspecified value
   * - 0x108
     - DESC_COUNT
     - RW
     - 0
     - [7:0], descriptors in the list
   * - 0x10C
     - LOAD_CTRL
     - RW
     - 0
     - START [0] (writing 1 requests a list, reads 0), QUIESCE [1] (mode of
       the next list, kept)
   * - 0x110
     - LOAD_STATUS
     - RO
     - 0
     - BUSY [0] (a list requested, held or running), PENDING [1] (commit
       pending), HOLDING [2] (same as STATUS.HOLD), ERROR [11:8] (code of the
       last list, 0 when good), INDEX [23:16] (descriptor index of the error)
   * - 0x114
     - LOADED
     - RO
     - 0
     - COPY0 [5:0] and COPY1 [13:8], the loaded bit of copy 0 and copy 1 of
       each table, bit t for the table of type t (RATE 0, AIR 1, BAD 2, MAP 3,
       PILEUP 5). Bits 4 and 12 (COEF) read 0.

ERROR and INDEX are cleared when a list is captured and set when it aborts.
The loaded bits are described in Tables that a mode needs.

Counters and statistics
~~~~~~~~~~~~~~~~~~~~~~~

Counters wrap at 2^32.

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x200
     - VIEW_COUNT
     - RO
     - 0
     - accepted headers
   * - 0x204
     - ORPHAN_COUNT
     - RO
     - 0
     - orphan beats
   * - 0x208
     - CUT_COUNT
     - RO
     - 0
     - cut beats
   * - 0x20C
     - GAP_COUNT
     - RO
     - 0
     - sequence gaps
   * - 0x210
     - TRUNC_COUNT
     - RO
     - 0
     - truncated views
   * - 0x214
     - PIXEL_COUNT
     - RO
     - 0
     - pixels sent on m_axis, pads included (see Statistics and the output)
   * - 0x300
     - STAT_VIEW
     - RO
     - 0
     - view number of the last trailer
   * - 0x304
     - STAT_SUMMARY
     - RO
     - 0
     - summary [7:0] and received count [31:16] of the last trailer
   * - 0x310 + 4f
     - STAT_FLAG_COUNT[f]
     - RO
     - 0
     - f = 0 to 6, pixel beats of the last view with flag f
   * - 0x340 + 4m
     - STAT_MIN[m]
     - RO
     - 0
     - minimum of material m over the last view's non-padded pixels,
       sign-extended, 0x00007FFF when that view had none
   * - 0x360 + 4m
     - STAT_MAX[m]
     - RO
     - 0
     - maximum likewise, 0xFFFF8000 when that view had none

The per-view accumulators run over the plain pixel beats as the compressor
takes them. When it takes a trailer, which is at the edge after which the
trailer is first offered on ``m_axis``, they are copied to the STAT
registers, together with the trailer's view number, plain summary and count,
and restarted (see Statistics and the output).

Drift status
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x380 + 4b
     - DRIFT_OFFSET[b]
     - RO
     - 0
     - o_b of bin b, signed 27 bits with 20 fraction bits, sign-extended,
       one word per bin b < BINS
   * - 0x3A0 + 4b
     - DRIFT_ESTIMATE[b]
     - RO
     - 0
     - d_b >>> 11, the estimate of bin b with 25 fraction bits (its 11 low
       bits are not shown), one word per bin b < BINS

DRIFT_OFFSET holds the offsets copied by the last view that copied them
(see Air-drift tracking), and DRIFT_ESTIMATE the estimates after the last
update or clear. Each word changes at one edge, so every read returns one
coherent value, the value held in the first cycle of its access phase. Reads
of different bins may fall on either side of an update.

Compression status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 20 9 13 49

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x3C0
     - COMPRESS_VIEW
     - RO
     - 0
     - view number of the last compressed view whose trailer was sent
   * - 0x3C4
     - COMPRESS_LENGTH
     - RO
     - 0
     - B, the code bits of that view, without the zero bits and the view
       field

Both words change at the edge that ends the handshake of a compressed view's
trailer on ``m_axis``, and a view without compression leaves them as they
are. Each read returns the value held in the first cycle of its access
phase, so it is coherent. A read of the two words may fall on either side of
an update.

Interrupt events
~~~~~~~~~~~~~~~~

An event sets its IRQ_STATUS bit. ``irq_o`` is the OR of IRQ_STATUS &
IRQ_ENABLE.

=============  ==================================================
bit            event
=============  ==================================================
LOAD_DONE      a list ended without error
LOAD_ERROR     a list was aborted
COMMIT_DONE    the active epoch flipped
TRUNCATED      a view closed short (padded)
OVERLONG       a view closed with cut beats
ORPHAN         an orphan beat was dropped (one event per beat)
SEQ_GAP        a header with a view-number gap was accepted
FLUX_FAULT     a view's flux was 0 or its two-beat header was ended
ROW_WIDE       a header was accepted whose epoch has charge sharing
               or binning on and whose ROW_PIXELS is above ROW_MAX
=============  ==================================================

Calibration
-----------

Calibration data lives in system memory as a list of descriptors, each naming
one table image. Software writes the staging parameters, DESC_BASE and
DESC_COUNT and sets LOAD_CTRL.START. The loader fetches the list, checks and
writes every table into copies that no live pixel reads, and then commits the
new set at a view boundary.

Descriptor
~~~~~~~~~~

Descriptor i is 32 bytes at DESC_BASE + 32 * i, little-endian, and is fetched
as one four-beat burst.

=====  ========  ==============================================================
word   bits      field
=====  ========  ==============================================================
0      [2:0]     type: 0 RATE, 1 AIR, 2 BAD, 3 MAP, 4 COEF, 5 PILEUP
0      [7:3]     reserved, zero
0      [15:8]    first group (COEF only, ignored otherwise)
0      [23:16]   group count (COEF only, ignored otherwise)
0      [31:24]   reserved, zero
1      [31:0]    image length in bytes
2, 3   [63:0]    source address, 8-byte aligned (bits at and above ADDR_W
                 ignored)
4      [31:0]    expected CRC-32 of the image bytes (IEEE 802.3, as zlib
                 computes it)
5-7              ignored
=====  ========  ==============================================================

Memory images
~~~~~~~~~~~~~

Each image must have exactly the length given here. Every entry is aligned
so that it never straddles a 64-bit beat.

.. list-table::
   :header-rows: 1
   :widths: 10 28 62

   * - type
     - length in bytes
     - layout
   * - RATE
     - 512
     - segment s at byte 16s as 32-bit words g0, g1, g2, 0, each
       coefficient in bits [23:0] with its sign in bit 23
   * - AIR
     - PIXELS_MAX * 8 * ceil(BINS / 4)
     - pixel p at byte p * 8 * ceil(BINS / 4), bin b in 64-bit word b / 4 of
       the entry at bits [16(b mod 4)+15 : 16(b mod 4)], unsigned Q4.12,
       unused bits ignored
   * - BAD
     - PIXELS_MAX / 8
     - bit p mod 64 of 64-bit word p / 64 is set when pixel p is bad
   * - MAP
     - PIXELS_MAX
     - byte p is the group of pixel p and must be below GROUPS
   * - PILEUP
     - 256 * (BINS - 1)
     - entry of segment s and bin b (1 to BINS - 1) at byte
       8 * ((BINS - 1) * s + b - 1) as 32-bit words p0, p1, each coefficient
       in bits [23:0] with its sign in bit 23
   * - COEF
     - count * ROUNDS(d) * LANES * 4, d the captured degree
     - slot k of group first + i at 32-bit word i * ROUNDS(d) * LANES + k,
       coefficient in bits [23:0]. Slots k >= SLOTS(d) are padding (zero
       in generated images).

Bits [31:24] of a RATE, PILEUP or COEF word and the fourth word of a RATE
segment are ignored. Padding slots are stored but never read, so their contents do not
matter beyond the CRC. Padding every group to ROUNDS(d) * LANES slots makes
each group start at bank 0 and puts the two coefficients of a beat into two
different banks. Per-pixel
tables always cover PIXELS_MAX pixels whatever PIXELS_PER_VIEW is. For an
epoch with binning on, entry p of AIR and MAP belongs to block p of the
output geometry (see 2x2 binning), and BAD keeps the physical pixel index.
The images have the same length and layout, and the entries above the last
block are not read.

AXI reads
~~~~~~~~~

The loader issues INCR bursts of up to 16 beats of 8 bytes that never cross a
4 KB boundary, keeps up to four bursts outstanding, always on ARID 0, and
holds RREADY high. How an image is split into bursts is not specified. A burst
ends at the beat with RLAST, so the fabric must return exactly ARLEN + 1 beats
with RLAST on the last.

Checks and error codes
~~~~~~~~~~~~~~~~~~~~~~

Each descriptor is checked in the order of the table below, and the first
failing check aborts the list. An error response on a beat of the descriptor
itself is reported as AXI ahead of every other check of that descriptor.
TYPE, ALIGN, GROUP, LENGTH and LIVE are checked before any data of the image
is read. A DESC_BASE that is not 32-byte aligned is reported as ALIGN with
INDEX 0 before any descriptor is read, unless DESC_COUNT is 0. AXI and
MAP_ENTRY are then checked beat by beat as the image
arrives, so the first failing beat decides, and AXI comes first within a
beat. The end-of-list checks run after the last descriptor, with
INDEX = DESC_COUNT.

.. list-table::
   :header-rows: 1
   :widths: 6 14 80

   * - code
     - name
     - cause
   * - 0
     - OK
     - the last list ended without error
   * - 3
     - TYPE
     - type above 5, or a reserved bit of word 0 set
   * - 4
     - ALIGN
     - source address not 8-byte aligned, or DESC_BASE not 32-byte aligned
       (reported with index 0, and only when DESC_COUNT > 0)
   * - 6
     - GROUP
     - COEF with group count 0 or first + count > GROUPS
   * - 5
     - LENGTH
     - image length other than the one given for the type, build and
       captured degree
   * - 7
     - LIVE
     - COEF naming a group that the active epoch's map references (never
       checked in a quiesced list)
   * - 1
     - AXI
     - RRESP other than OKAY on any beat, descriptor beats included
   * - 10
     - MAP_ENTRY
     - a MAP byte at or above GROUPS
   * - 2
     - CRC
     - CRC-32 of the image differs from word 4, checked at its end
   * - 9
     - INCOMPLETE
     - end of list: STATUS.CALIBRATED is clear and the list did not load
       every one of RATE, AIR, BAD and MAP
   * - 8
     - INVALID
     - end of list: the map that the new set will use references a group
       that is not valid at the captured degree
   * - 12
     - MODE_TABLE
     - end of list: the captured MODES enable pile-up correction and the
       PILEUP copy that the new epoch would select is not loaded, or the
       captured BINNING differs from the active epoch's and the list did
       not load both AIR and MAP
   * - 11
     - LOST
     - the write pass of a quiesced list failed a check that its verify pass
       had passed (INDEX is that of the failing check in the write pass)

On any error the loader stops issuing, drains every outstanding beat,
records the code and index, raises LOAD_ERROR and does not commit. Tables
already written by the aborted list sit in copies that are not selected and
are harmless.

Each coefficient group has a valid bit and a degree tag. A COEF descriptor
clears the valid bits of all its groups when it starts writing and sets them,
tagged with the captured degree, when its CRC matches. Loading a MAP builds
the mask of groups that it references. When a list loads several MAP
descriptors, the last one decides the mask.

Epochs and commit
~~~~~~~~~~~~~~~~~

The RATE, AIR, BAD, MAP and PILEUP tables each have two copies, and the
coefficient banks hold every group once. An epoch bit names the calibration
set in use. For each of the two epochs the block keeps a record with:

* the copy select of each of RATE, AIR, BAD, MAP and PILEUP,
* the mask of groups that its map references,
* the committed parameters (DEGREE, FLUX_REF, STARVE_MIN, SAT_LEVEL,
  RATE_SHIFT, X_MAX, MODES, DRIFT, OUT_SHIFT of every material and EDGE_GAIN
  and CORNER_GAIN of every bin).

A view samples the active epoch when its header is accepted, and every pixel
of the view, pads included, carries that epoch and reads every table with its
epoch's selects and parameters. Pads read tables like real pixels and their
results are discarded. A pixel is in flight from its handoff by the ingress
until the compressor takes its plain beat from the packer. For a view without
compression that is the edge after which its beat is first offered on
``m_axis``. For a compressed view it is not seen at the ports: it comes after
the pixel was accepted at the input and before the data beat that holds the
first bit of the pixel's codes is first offered (see Sinogram compression). The compressor reads no table, so
the pixel's epoch is free from then on, and a list that waits for the drain
never waits for a compressed view to close. With binning, a pixel stops
being in flight when the block that absorbs it is formed, and the block is in
flight from then until the compressor takes its beat (see 2x2 binning). Each
epoch has an in-flight counter.

A list runs as follows:

#. Software writes the staging parameters, DESC_BASE, DESC_COUNT and
   LOAD_CTRL (START, optionally with QUIESCE).
#. The request is held, with LOAD_STATUS.BUSY set, until no list runs, no
   commit is pending and no pixel of the non-active epoch is in flight. The
   loader then captures DESC_BASE, DESC_COUNT, QUIESCE and the staging
   parameters. A START written while one is held is merged with it.
#. Each table is written into the copy that the active epoch does not select,
   and coefficients into their groups.
#. The end-of-list checks run, and the commit becomes pending
   (LOAD_STATUS.PENDING) and LOAD_DONE is raised. LOAD_DONE or LOAD_ERROR is
   set at most 8 cycles after the list's last read beat, beats drained after
   an error included. A list that reads no beat ends at most 8 cycles after
   its capture, or, when quiesced, after no view is active and no pixel is in
   flight.
#. The commit takes effect when the next header is accepted, or at once if no
   view is active. The new epoch's record is derived from the active record:
   the selects of the tables that the list loaded are flipped and the others
   kept, the group mask is replaced when the list loaded a MAP and kept
   otherwise, and the parameters are the captured ones. The epoch bit then
   flips, COMMIT_DONE is raised and STATUS.CALIBRATED is set. A header
   accepted in the commit cycle samples the new epoch, and the first view to
   sample it carries NEW_CALIBRATION.

The record is never derived from the new epoch's own older record, which is
two commits old and may select copies that were never written or name groups
that have since been rewritten.

An empty list (DESC_COUNT 0) commits the captured parameters alone.

The first commit after reset, and every commit while STATUS.CALIBRATED is
clear, must load all of RATE, AIR, BAD and MAP (otherwise INCOMPLETE). Its map
must reference only groups that are valid at the captured degree, so every
group it uses must have been loaded since reset.

The commit protocol gives the following guarantees:

* Every pixel of a view uses the calibration set committed before the view's
  header, and a reload commits only at a view boundary and loses no pixel.
* The loader never writes a table copy or a coefficient group that a pixel in
  flight, or a future pixel of a live epoch, reads. Table reads and loader
  writes therefore always go to different copies, and a coefficient bank is
  never read and written at one group.

Tables that a mode needs
~~~~~~~~~~~~~~~~~~~~~~~~

Each copy of RATE, AIR, BAD, MAP and PILEUP has a loaded bit, read in
LOADED. A reset clears every bit. A descriptor clears the bit of the copy
that it writes once its checks before the image read (TYPE, ALIGN, GROUP,
LENGTH and LIVE) have passed, at the point where a COEF descriptor clears
its groups' valid bits, and sets it when its CRC matches. A copy left by a
list that aborted during or after its image read therefore reads as not
loaded, and a descriptor that fails an earlier check leaves the bit as it
was. The
verify pass of a quiesced list writes nothing and changes no bit, and its
write pass clears and sets them like a normal list.

At the end of a list, after INCOMPLETE and INVALID, the commit is refused
with MODE_TABLE when the captured MODES have PILEUP set and the PILEUP copy
that the new epoch would select (the active select, flipped if the list
loaded PILEUP) is not loaded. In the verify pass of a quiesced list, a PILEUP
descriptor of the list whose CRC matched counts as loading that copy. As for
every end-of-list error, INDEX is DESC_COUNT, LOAD_ERROR is raised, nothing
is committed and the active epoch keeps running with its own tables and
modes. A list with pile-up off never needs PILEUP, and a list that loads
PILEUP with the mode off is allowed.

In the same check, the commit is also refused with MODE_TABLE when the
captured MODES.BINNING differs from the BINNING of the active epoch (0
before the first commit) and the list did not load both AIR and MAP,
because the layout of these two tables depends on the mode. A list that
loads only one of them, or neither, is refused. In the verify pass of a
quiesced list, an AIR or MAP descriptor whose CRC matched counts as loaded.
A list that keeps the binning enable may load AIR and MAP or not. The first
list after reset loads every table, so it may set BINNING either way. When a
list is refused for both reasons, the code is MODE_TABLE once.

Quiesced list
~~~~~~~~~~~~~

The banks hold exactly GROUPS groups, so a map may reference all of them and
a normal list could then never reload coefficients. A list started with
LOAD_CTRL.QUIESCE = 1 reloads groups that the active map uses:

#. Verify pass. The loader runs the whole list without writing, with every
   check but LIVE and every CRC. For INVALID a group counts as valid at the
   captured degree when it is valid now or when this pass has verified it. An
   error aborts the list with no effect on the tables.
#. Hold. STATUS.HOLD is set and no new header is accepted (TREADY low for
   header beats). A header that is presented still pads a short view. Pixel,
   cut and orphan beats are still accepted.
#. Once no view is active and no pixel is in flight, the write pass runs the
   list again with writes and with LIVE skipped.
#. LOAD_DONE is raised, the hold is released and the commit becomes pending
   at one edge, and the commit takes effect at the next, so PENDING reads 1
   for one cycle and a header accepted in that cycle samples the new epoch.

An error in the write pass means that memory changed between the passes. It
reports LOST, clears STATUS.CALIBRATED (input blocked until a full list
commits) and releases the hold. A quiesced list waits in its hold for as long
as a short view stays active, for instance while CTRL.ENABLE is clear.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - requests that meet
     - outcome
   * - A commit becomes pending in the cycle the last pixel of a view is
       accepted.
     - The view keeps the epoch it sampled at its header, and the commit
       applies from the next view. It takes effect once the last pixel has
       been handed on (no view active) or at the next header, whichever comes
       first.
   * - A commit is pending and a header is accepted in the same cycle.
     - The commit takes effect and the header samples the new epoch.
   * - A header arrives during padding (of a short view closed by an earlier
       header, by timeout or by an ended two-beat header).
     - The header is held until the pads are emitted and the view is closed,
       then accepted. It never shifts the padded view.
   * - A header arrives while the record FIFO is full.
     - If a view is open, the header closes it and is held until the packer
       pops a record. If no view is open, the header does not wait for room,
       because the new view's record is pushed only at its own close.
   * - APB writes to staging parameters, DESC_BASE, DESC_COUNT or QUIESCE
       during a list.
     - Writes made before the START write are used. Writes after the list's
       first descriptor read is issued (or, for an empty list, after
       LOAD_DONE) affect only the next list. For writes in between, the order
       is free.
   * - START while a list runs, while a START is held, or with a commit
       pending.
     - Held (LOAD_STATUS.BUSY) until the list has ended, the commit has
       taken effect and the previous epoch has drained. Repeated STARTs merge
       into one request.
   * - START near the capture of a held START.
     - A START that takes effect at an edge before the one where the last of
       the three conditions above is met merges with the held one. The
       previous epoch has drained at the edge at which the compressor takes
       its last pixel beat (see Epochs and commit). A START written after the held list's first descriptor read
       is issued (or, for an empty list, after its LOAD_DONE) is a new request
       that runs after it. For a START in between, either outcome is allowed.
   * - A COEF descriptor names a group that the active map references.
     - LIVE error, the list aborts before the group is written and nothing is
       committed. Use a quiesced list to reload such groups.
   * - A commit that changes MODES.CHARGE_SHARING between back-to-back
       views, while the last row of the earlier view is still held in the
       neighbour unit.
     - Each view runs in the mode of its own epoch. The later view's pixels
       leave after every pixel of the earlier view, and the trailers follow
       their views. The same holds when the later view runs with charge
       sharing off because of ROW_WIDE.
   * - A commit that changes MODES.PILEUP between back-to-back views under
       output backpressure.
     - Each pixel is corrected in the mode of its own view's epoch. The first
       pixel after the change may start up to F cycles late (Performance), and
       no pixel is lost or reordered.
   * - A list that reloads PILEUP while views run with pile-up on.
     - It writes the copy that the active epoch does not select, and clears
       and sets that copy's loaded bit only. The new coefficients apply from
       the view that samples the new epoch.
   * - A list that enables pile-up while the PILEUP copy that the new epoch
       would select is not loaded.
     - MODE_TABLE at the end of the list. Nothing is committed and views keep
       running in the active epoch.
   * - A commit that turns MODES.BINNING on or off between back-to-back
       views under output backpressure.
     - Each view runs in the mode of its own epoch, with one beat a block or
       a pixel. The blocks of the binned view, the flush of its last block
       row included, leave before the first beat of the next view, and the
       trailers follow their views.
   * - A list that changes MODES.BINNING without loading both AIR and MAP.
     - MODE_TABLE at the end of the list. Nothing is committed and views keep
       running in the active epoch with its own tables and modes.
   * - A commit in the cycle the last pixel of a view with charge sharing on
       is accepted.
     - As for any view, the commit applies from the next view, and the held
       pixels of the view keep its epoch's tables, gains and mode.
   * - A commit that loads AIR takes effect while the last row of the view
       before it is still upstream of the log unit, with drift tracking on.
     - The view before keeps its offsets and its reference pixels update the
       estimates. The clear is applied by the first pixel of the first view
       that samples a set with the new AIR table, after those updates, and
       that view copies the cleared estimates.
   * - Back-to-back views with drift tracking on, with or without an idle
       gap, with the queues full under output backpressure.
     - Every view copies the estimates after the last reference pixel of the
       view before it. The outputs do not depend on the gap or the stall.
   * - A commit that turns MODES.DRIFT on or off between back-to-back views.
     - Each view runs in the mode of its own epoch. A view with the mode off
       neither updates nor subtracts, and the next view with it on copies
       the estimates kept since.
   * - An APB read of DRIFT_ESTIMATE or DRIFT_OFFSET while pixels update or
       copy them.
     - The read returns the value held in the first cycle of the access
       phase. An update or copy at the edge that ends that cycle is not seen.
   * - Output backpressure during a commit.
     - The commit is unaffected. Backpressure only delays the drain of the
       old epoch, and so the capture of the next list.
   * - An IRQ event at the clock edge where a W1C write clears its bit (the
       edge that ends the write's completing cycle).
     - The bit stays set. An event at an earlier edge of the same access is
       cleared by the write.
   * - A register changes (an event, a counter, a statistic or the loader
       state) while an APB read of it is in its access phase.
     - The read returns the value held in the first cycle of the access
       phase.
   * - A table read by a pixel and a loader write to the same table.
     - They go to different copies by construction. The loader writes only
       the copy that the active epoch does not select, and it starts only
       after the other epoch has drained.
   * - A coefficient read and a loader write to the same bank.
     - They go to different groups. A normal list refuses live groups, and a
       quiesced list writes only while no pixel is in flight.
   * - A header while STATUS.HOLD is set.
     - Held until the quiesced commit, then accepted under the new epoch. A
       short view is still padded.
   * - A beat arrives as the idle timeout of its view expires.
     - The view closes at the end of the VIEW_CLOSE_TIMEOUT-th consecutive
       cycle with TVALID low. A beat in the next cycle finds it closed (a
       pixel beat is an orphan), and a beat one cycle earlier restarts the
       count.
   * - An APB write and an input beat at the same clock edge (for example
       PIXELS_PER_VIEW written as a header is accepted, or CTRL.ENABLE
       cleared as a beat is accepted).
     - The beat sees the register value from before the write.
   * - CTRL.ENABLE cleared in the middle of a view.
     - Input stops with nothing lost, and the view is not closed by the
       timeout while TVALID stays high.
   * - An APB access in the first cycle after reset.
     - Completes normally with its one wait state, and a read returns reset
       values.
   * - LOAD_DONE and a header accepted in the same cycle.
     - The header takes the old set. The commit waits for the next header or
       for the end of that view.
   * - The verify pass of a quiesced list ends as a header is accepted.
     - The header is taken under the current epoch, and the write pass waits
       for its view to end.
   * - LOST while a header waits in the hold.
     - STATUS.CALIBRATED clears at the edge where the hold drops, so the
       header is not accepted until a new set has been committed.
   * - CTRL.ENABLE cleared while a short view is padded.
     - The pads are finished, and the next header waits for ENABLE.
   * - VIEW_CLOSE_TIMEOUT written below the running idle count.
     - The view closes at the end of the next cycle with TVALID low.
   * - A header while the last pixel of the previous view is still stalled
       inside the block (output backpressure).
     - The header can be held with TREADY low for longer. It is then
       accepted as usual, and only the timing of TREADY changes.
   * - Recovery after LOST.
     - A normal list cannot reload the groups of the active map (LIVE), so a
       quiesced list or a list with a new MAP is needed.
   * - A LOAD_CTRL write that sets START.
     - The same write sets QUIESCE, which then applies to the list that it
       requests.
   * - A write with some PSTRB bits clear.
     - START and the IRQ_STATUS bits act only when their byte is strobed. A
       write with PSTRB 0 to a writable register changes nothing and returns
       no error.
   * - A trailer taken by the compressor while software reads the STAT
       registers.
     - Every STAT register changes at the same edge, the one after which
       the trailer is first offered on ``m_axis``. Software that needs
       the figures of one view reads STAT_VIEW before and after the others
       and repeats if it changed. Until the first trailer after reset, every
       STAT register reads its reset value of 0.
   * - Reset asserted during an APB access.
     - The access has no effect. If the master holds it through the release,
       it completes after the release with its one wait state, and a write
       takes effect then.
   * - PRDATA and PSLVERR in a cycle that completes no access (idle, setup
       phase or wait state).
     - Both are 0.
   * - A commit that turns MODES.COMPRESS on or off while views of the old
       epoch are still in flight, under output backpressure.
     - Each view keeps the mode of the epoch it sampled at its header. Views
       leave in order, and a plain view waits for the trailer of the
       compressed view before it.
   * - ROW_PIXELS or PIXELS_PER_VIEW written between a header and the view's
       first output beat.
     - The view's rows and pixel count are those sampled at its header. The
       compressor takes the rows from the row ends that travel with each
       pixel and counts the pixels itself.
   * - A compressed view's trailer handshake while software reads
       COMPRESS_VIEW and COMPRESS_LENGTH.
     - Both change at the edge that ends the handshake. A read returns the
       value of its first access cycle. Software that needs a matching pair
       reads COMPRESS_VIEW before and after COMPRESS_LENGTH and repeats if it
       changed.

Commit protocol model
---------------------

The commit protocol is model-checked with rumur. The model is
``model/commit.m`` and ``model/run.sh`` runs it for the one-beat and the
two-beat header, then applies each known fault below to a copy of the model
and checks that it is caught.

The model holds the loader with up to three lists from reset, each loading
any subset of AIR, MAP and two coefficient groups, with degree 1 or 2, in
normal or quiesced mode, and with an abort possible at any step. It holds the
two epoch records with the derivation rule, the held and merged START, the
pending and immediate commit, and the quiesced verify pass, hold and write
pass. On the input side it has headers that wait on the link with TVALID
high, views of two pixels that are padded before a waiting header or at the
idle timeout, and two-beat headers with their abort. Two pixels can be in
flight at once. Each reads AIR, then MAP, then its group, and any stage can
stall for any time, so pixels of two epochs overlap in every order.

It checks the following:

* No write reaches a table copy or a group that a pixel in flight, the active
  view or a future view of a live epoch reads.
* Every read returns the content committed for the pixel's epoch, so every
  pixel of a view uses the set committed before its header.
* A commit never selects an unloaded copy or an invalid group, and the set
  checked at the end of a list is unchanged when it commits.
* An epoch record is never replaced while its epoch is live, and the active
  view always belongs to the active epoch.
* From every reachable state the list can end, the commit can happen, a held
  START can be captured and the pipeline can drain. This progress check runs
  with two lists, and the other checks with three.

The model leaves out the following, which the tests cover instead:

* Cycle timing. Stages stall for any time, which includes every timing of
  the RTL, so there is no separate cycle-level pipeline model. The pipeline
  writes protocol state only through the in-flight counters and the view
  active state, and both are modelled.
* RATE and BAD, which behave as AIR does, and every parameter but the degree.
* Reset, CTRL.ENABLE, cut and orphan beats, the record FIFO and SEQ_GAP.
* More than two groups, two pixels in flight, two pixels a view or three
  lists. Descriptors are taken in a fixed order (AIR, MAP, then groups in
  ascending order).
* Fairness. The progress checks show that no reachable state is stuck, not
  that every run makes progress.

Faults that the model catches, each with the test that covers it in the RTL:

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - fault
     - failing case found
     - test
   * - own_record
     - The new record derived from the epoch's own older record selects a
       never-written MAP copy after an AIR-only reload.
     - test_reload_air_only
   * - no_first_commit_rule
     - An incomplete first list commits over unloaded copies.
     - test_first_list_incomplete
   * - start_while_pending
     - A list captured while a commit is pending rewrites a group of the
       pending set, which then commits over an invalid group.
     - test_start_while_pending
   * - start_before_drain
     - A list captured before the old epoch drains commits over that
       epoch's record while its pixels are still in flight.
     - test_start_before_drain
   * - pads_not_active
     - An immediate commit during padding lets the next list write a group
       that the pads still read.
     - test_commit_timeout_pad
   * - flux_not_active
     - An immediate commit between the header beat and the flux beat leaves
       the view's real pixels on the old epoch after the flip.
     - test_commit_between_header_beats
   * - no_live_check
     - A coefficient write reaches a group that the active map uses.
     - test_coef_live_group
   * - write_pass_before_drain
     - The quiesced write pass and its commit run while a view of the old
       epoch is still active.
     - test_quiesce_write_after_drain
   * - header_during_hold
     - A header accepted during the hold opens a view that the quiesced
       commit then overtakes.
     - test_quiesce_header_held
   * - hold_blocks_padding
     - If the hold also stopped padding, a short view with the next header
       waiting would never end and the quiesced list would never finish.
     - test_quiesce_pads_short_view

Writing the model settled these rules, which are given in the sections above:
a waiting header pads a short view during the hold, a header accepted in a
commit cycle samples the new epoch, INVALID in the verify pass counts the
verified groups, INCOMPLETE applies again after LOST, reset clears the group
valid bits, and pads read every table and count as in flight.

The last run of ``model/run.sh`` found no error in either header build and
caught every fault above. The safety checks explored 8.4 million states for
the one-beat header and 9.7 million for the two-beat header, in 85 to 166
seconds each on eight threads of a loaded machine, and each progress check
took under 10 seconds. The whole script took about 7 minutes, most of it in
compiling and running the two safety checks.

Design notes
------------

The following points depart from the block's first architecture. We keep
them for these reasons:

* The flux norm is added, x = ln(I0) - ln(I) + ln(flux / FLUX_REF). The
  measured count scales with the tube flux, so subtracting the norm would
  double the drift instead of removing it.
* The idle timeout counts only cycles with ``s_axis_tvalid`` low. Counting
  cycles without a transfer would close a view that the block itself stalls
  (output backpressure, ENABLE clear) and turn its remaining pixels into
  orphans.
* A view counts as active for commits from its header beat until its last
  pixel or pad has been emitted, not only while it is open. Otherwise an
  immediate commit after a timeout close could overtake the view's pad pixels,
  or fall between the two beats of a header, and the next list would write
  table copies that those pixels still read.
* A quiesced list mode reloads groups that the active map references. The
  banks hold exactly GROUPS groups, so a map that uses every group would
  otherwise lock its coefficients until reset.
* RREADY is low in reset, and the AXI read fabric is reset with the block, so
  no read beat from before a reset is taken as data of a later list.
