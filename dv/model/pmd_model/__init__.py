"""Bit-exact transaction-level reference model of the material-decomposition front end.

The model is driven by what a testbench sees at the ports of pmd_top and predicts the
output stream, the register file and the loader outcomes.  It never looks at cycle
timing except where the specification makes a result depend on it (the idle timeout and
the loader's status bits), and it takes the commit instant from the testbench, checking
that it is legal.

Usage::

    from pmd_model import Config, Model, Memory

    cfg = Config()                       # default build (BINS 4, MATERIALS 3, ...)
    mem = Memory()                       # byte-addressed image of the AXI RAM
    model = Model(cfg, mem.read, resp_error=mem.resp_error)

    # registers: every access returns what the block must answer
    assert model.apb_write(0x100, desc_base) is False       # False = no PSLVERR
    model.apb_write(0x108, desc_count)
    model.apb_write(0x10C, 1)            # START, the list is decoded from memory now
    read = model.apb_read(0x110)         # RegRead(data, mask, pslverr)
    assert (dut_value & read.mask) == (read.data & read.mask)

    # loader: the testbench reports when it sees the epoch flip (COMMIT_DONE)
    model.commit_observed()
    model.load_end_observed()            # optional, needed for quiesced lists
    model.read_burst(beats)              # AR handshake on m_axi, beats = ARLEN + 1
    model.read_beat(rlast)               # R handshake on m_axi
    model.commit_seen(edge)              # COMMIT_DONE seen on irq_o, reported at once

    # input stream, in acceptance order
    model.stream_beat(tdata, tuser)      # one accepted s_axis beat
    model.stream_idle(cycles)            # consecutive cycles with TVALID low
    model.stream_stall()                 # a cycle with TVALID high and TREADY low

    # output stream: expected beats in order, or let the model compare
    beat = model.expected[0]             # OutBeat(tdata, tlast)
    model.check_output(tdata, tlast)     # one m_axis handshake seen by the testbench
    assert not model.errors

    model.reset()                        # rst_ni pulse (memory image is kept)

Events are reported in the order the block saw them.  Within one cycle, report the
stream beats before an APB write of that cycle (a beat accepted in the cycle that
clears CTRL.ENABLE is legal), and call ``clock(edge)`` before the events of each edge
so that a W1C write keeps the IRQ_STATUS bits raised at its own edge.  ``commit_observed`` goes before the header beat whose
acceptance applied the commit; otherwise it goes where no view is active, or, while a
view is active, anywhere before the header or timeout that ends it (the model then
applies it there, and a pixel beat in between is an error).  Reported at the commit edge
itself, after the reads whose first access cycle ends at that edge and ahead of that
cycle's beats, it also times LOAD_STATUS.PENDING.  The idle timeout closes
a view once ``stream_idle`` has counted VIEW_CLOSE_TIMEOUT cycles, so a beat after
exactly that many idle cycles finds the view closed.  A list is captured when its
START is written or, if it is held, once no commit is pending and no pixel of the old
epoch can still be in flight (see below).  A START written while one is held merges with
it, and one reported after the capture is a new request.  Staging registers and the memory
image must not change between START and the block's first descriptor read.

A pixel of a view without compression leaves flight at its beat's first offer, or at its
handshake when offers are not reported.  The block takes a compressed pixel at an edge that
the ports do not show, so the model gives it a window: it opens at the edge after the model
predicted the pixel and closes at the first offer of the data beat that holds the pixel's
first code bit.  ``model.flight(epoch)`` returns IN_FLIGHT, MAYBE_IN_FLIGHT (only compressed
pixels inside their window) or NONE_IN_FLIGHT.  A held list is captured as soon as the old
epoch is no longer certainly in flight, and ``model.captures`` keeps a record of every capture
(``edge``, ``epoch``, ``drain``, the earliest edge at which the old epoch can have drained, and
``closed``, the edge at which its last window closed).  ``capture_observed(edge)`` checks a
capture seen at the ports (a list's first descriptor read) against ``drain``.  A late capture
is not checked, because the specification gives no delay from the drain to the capture.  A
quiesced write pass is accepted anywhere no pixel is certainly in flight.

A register bit is left out of ``RegRead.mask`` only while its edge lies in a window that the
specification leaves open.  STATUS.VIEW_ACTIVE is left out while the last pixels of a view
may still wait for the rate stage, and STATUS.IN_FLIGHT while only compressed pixels inside
their window may be in flight.  VIEW_ACTIVE reads 1 in the cycle in which a header is
accepted, so the testbench passes ``header=True`` to ``apb_read`` for a read whose first
access cycle is that cycle.

LOAD_STATUS.BUSY rises at the edge after the one at which the START write takes effect and
falls when the last list requested ends.  A list ends once it has every read beat that its
outcome needs and no burst is due, at most 8 edges after its last beat.  A list that reads
nothing ends at most 8 edges after its capture, which the model takes to come at its own
capture edge or the one after.  The model therefore needs every AR and R handshake of m_axi
(``read_burst`` and ``read_beat``) at its edge, and leaves BUSY out between the list's last
beat and the bound.  LOAD_STATUS.PENDING runs from the end of a good list to its commit, and
from a quiesced list's LOAD_DONE to its commit, which follows one edge later.  STATUS.HOLD
and LOAD_STATUS.HOLDING rise at the end of a quiesced list's verify pass, which lies between
its last beat and the write pass's first AR handshake, and fall at the list's end.  The end
of a quiesced list is known from its commit, so the testbench reports the commit edge with
``commit_seen`` as soon as it sees COMMIT_DONE, ahead of the events before it.  Without
``clock`` no edge is known, and BUSY, PENDING, HOLDING and STATUS.HOLD are left out.

PIXEL_COUNT and the STAT registers change at the edge before a beat is first offered on
m_axis: report that offer with
``offer_output(tdata, tlast)`` ahead of any read whose first access cycle is the offer
cycle.  A beat handshaken without an offer report counts at ``check_output``, so the
counters are exact once every output beat has been reported.  A loader list runs in the model at
the instant it is captured, so LOAD_DONE, LOAD_ERROR, LOAD_STATUS.ERROR and LOADED are
predicted for the state after the list has ended: read them only after the block's
list has ended (LOAD_STATUS.BUSY clear or the interrupt seen).  A loaded bit whose copy a
list left with an error inside its first entry, where the block may not have written
yet, is masked out of LOADED until that copy is loaded again.

A view whose epoch has MODES.PILEUP set corrects every pixel for pile-up with the PILEUP
copy that the epoch selects, before the rate gain and the neighbour window.

A view with charge sharing in effect (MODES.CHARGE_SHARING in its epoch and ROW_PIXELS at
most ROW_MAX) predicts pixel p only once the last pixel of its 3x3 window has been reported
to ``stream_beat``, so its expected beats trail the input by about a row.  The last pixel
or pad of the view releases the rest.  Set ``Config.ROW_MAX`` to the build's PMD_ROW_MAX.

A view with binning in effect (MODES.BINNING in its epoch and ROW_PIXELS at most ROW_MAX)
yields one beat a 2x2 block, in block order.  Block k is predicted once its last member
that is a pixel of the view has been reported (with charge sharing, once the windows of
its members are complete), and the last pixel or pad of the view forms every block left.
The ``index`` of a block beat's info is the block index, ``binned`` is set, ``good`` holds
its number of good members, ``log_input`` its t per bin and ``absorbed`` the pixels that
it takes out of the in-flight count.  Physical pixels not yet absorbed by a formed block
count as in flight.  :func:`pmd_cal.block_calibration` makes the
block-indexed AIR and MAP tables.

A view whose epoch has MODES.DRIFT set subtracts the drift offsets from every pixel and lets
its reference pixels update the estimates, in the output geometry.  The first pixel of each
view clears the estimates when a commit that loaded AIR took effect since the header before,
and copies them into the offsets when drift tracking is in effect for the view.  The beat info
carries ``levels`` (v per bin), ``offsets``, ``reference`` and ``updates`` (the bins whose
estimate the beat updated).  ``model.estimates`` and ``model.offsets`` hold the state after
every pixel predicted so far, and reads of DRIFT_ESTIMATE and DRIFT_OFFSET are predicted
(``RegRead.mask``) only while no pixel is in flight.  During traffic, check them with
:class:`pmd_model.DriftReads`, which holds each read against ``model.drift_history``
(:class:`pmd_model.block.DriftHistory`: per bin every estimate in order, and the offsets that
every view copied)::

    reads = DriftReads(model)
    message = reads.check(addr, data)    # at the read's place in the event order
    assert message is None, message

A view whose epoch has MODES.COMPRESS set is predicted as its data beats and a trailer with
summary bit 7 set (:mod:`pmd_model.compress` codes and decodes them).  The plain beats still
feed the statistics, and the view's pixels are counted into PIXEL_COUNT at the trailer's
offer.  COMPRESS_VIEW and COMPRESS_LENGTH change at the trailer's handshake, when the view is
also appended to ``model.compressed_views`` (``number``, ``plain``, ``row_ends``, ``bits``
and ``data``).

Pure arithmetic lives in :mod:`pmd_model.arith` and the loader in
:mod:`pmd_model.loader`.  ``python -m pmd_model.logcheck`` checks the log on every
count from 1 to 2^20 - 1 against float64.
"""

from .arith import log_l, log_q412  # noqa: F401
from .block import DriftHistory, DriftReads, Model, ModelError, OutBeat, RegRead  # noqa: F401
from .config import Config  # noqa: F401
from .loader import EpochRecord, ListResult, Params  # noqa: F401
from .memory import Memory  # noqa: F401
