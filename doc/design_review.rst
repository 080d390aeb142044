Design review
=============

The block plan was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. A second reading of the plan added R11 to R15, and the
protocol model added R16. Each of these was fixed in the plan before the RTL
was written, and the fix is part of the interface specification. A reading of
the RTL against the specification before the release added R17, which was
fixed in the RTL. The plan of the later work was reviewed the same way, and
its cases L1 to L5 enter the table as their features are built.

Tests are named by their ``make test`` run, and a case is reported as the run name
followed by the test function. The model run is ``model/run.sh`` (``make model``),
and a model fault is a line of its fault list. Every run in the last column passes
on its own (``make run-<name>``, judged by ``dv/top/results.py``), and ``make model``
reports every named fault as caught.

.. list-table::
   :header-rows: 1
   :widths: 5 37 12 26 20

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - List A loads every table and commits into epoch 1. List B loads only
       AIR and commits into epoch 0, which keeps its own two-commits-old
       selects for MAP, BAD and RATE (never written) and an empty group mask,
       so views read unloaded tables and a later list may overwrite live
       groups. An empty list after reset commits over unloaded tables.
     - data corruption
     - The new record is derived from the active one. The first commit after
       reset must load every table.
     - protocol.reload_air_only, protocol.first_list_incomplete,
       loader.empty_list; model faults own_record and no_first_commit_rule
   * - R2
     - A view delivers 1,000 of 4,096 pixels and the link goes idle. The view
       never closes and a pending commit waits for ever.
     - hang
     - An idle timeout closes the view, pads it and marks TRUNCATED.
     - top.idle_close_short_view, top.malformed_views,
       protocol.commit_timeout_pad
   * - R3
     - A view is truncated right after bad pixel 99, and pad pixel 100 becomes
       its right candidate.
     - data corruption
     - A PADDED pixel is never a replacement candidate.
     - top.bad_pixel_ends_truncated_view
   * - R4
     - At BINS 2, header 7 is followed at once by header 8, which is taken as
       view 7's flux.
     - data corruption
     - A TUSER beat in place of the flux beat ends the pending header, whose
       view is padded in full with FLUX_FAULT.
     - bins2.two_beat_headers
   * - R5
     - At BINS 4 and RATE_SHIFT 12 with every bin at 65,535, the segment
       clamps to 31 but dx keeps the raw remainder, so the gain wraps.
     - data corruption
     - dx is forced to 2^RATE_SHIFT - 1 when the segment clamps.
     - top.full_scale_counts, bins6.full_scale_counts, unit.rate_corr
   * - R6
     - A lane frees while its last slots are still in the pipeline, and the
       next pixel overwrites its only operand set.
     - data corruption, hang
     - Two operand sets per lane, selected by a parity bit carried by each
       slot.
     - top.first_load_back_to_back, top.accuracy_degree1,
       top.accuracy_degree3, throughput, unit.horner_lane
   * - R7
     - A map table arrives eight entries a beat with RREADY high into a RAM
       written one entry a cycle, and seven of eight entries are lost while
       the CRC matches. Air entries straddle beats at BINS 2, 3, 5 and 6.
     - data corruption
     - Beat-aligned images, and table memories that take one beat a cycle.
     - loader.table_bursts_readback, lanes4.table_bursts (BINS 3),
       bins6.table_bursts_readback, loader.multigroup_degree3 (map entries
       of eight groups), bins2.build_views (BINS 2), lanes16.views (BINS 5)
   * - R8
     - One descriptor loads groups 10 and 11 at degree 3. A beat holds slot
       104 of group 10 and slot 0 of group 11, both for bank 0.
     - data corruption
     - Each group image is padded to ROUNDS(d) * LANES slots, and the length
       is checked.
     - loader.multigroup_degree3
   * - R9
     - The root slot needs x = 1.0, which unsigned Q0.16 cannot hold, and a
       signed 16-bit multiplier port reads u >= 0.5 as negative.
     - accuracy target missed
     - Signed 24 x 17 multiply with x zero-extended, and a root slot that
       bypasses the multiply.
     - top.accuracy_degree1, top.accuracy_degree3
   * - R10
     - List B finishes while view N is open, so its commit is pending. START
       for list C captures at once and overwrites B's tables before B
       commits.
     - data corruption
     - START is held until no commit is pending and the previous epoch has
       drained.
     - protocol.start_while_pending, protocol.start_before_drain,
       loader.start_while_commit_pending; model faults start_while_pending
       and start_before_drain
   * - R11
     - Output backpressure stops the input for longer than the idle timeout.
       The view is closed and padded, and its real remaining pixels become
       orphans. Clearing ENABLE in mid-view does the same.
     - data loss
     - The timeout counts only cycles with s_axis_tvalid low.
     - top.stall_beyond_timeout (backpressure and ENABLE clear)
   * - R12
     - With a view flux 10 % above FLUX_REF, subtracting the flux norm
       doubles the drift instead of removing it (about 780 LSB in every
       bin).
     - accuracy target missed
     - The flux norm is added.
     - top.flux_normalization
   * - R13
     - A header is accepted with no pixels after it and a commit is pending.
       The timeout closes the view, the commit lands at once and the next
       list starts while the view's pad pixels, still tagged with the old
       epoch, read the copies it writes. Below BINS 4 a commit between the
       header beat and the flux beat does the same to real pixels.
     - data corruption
     - A view counts as active for commits from its header beat until its
       last pixel or pad is handed on.
     - protocol.commit_timeout_pad, bins2.commit_between_header_beats;
       model faults pads_not_active and flux_not_active
   * - R14
     - The active map references all 64 groups, which the banks hold exactly.
       Every coefficient descriptor is then refused as live, even with the
       input stopped, so coefficients cannot be reloaded without a reset.
     - loss of function
     - Quiesced list: verify pass, header hold, drain, write pass and an
       immediate commit.
     - protocol.quiesce_reload_all_groups, loader.quiesced_reload,
       protocol.quiesce_write_after_drain, protocol.quiesce_header_held;
       model faults write_pass_before_drain and header_during_hold
   * - R15
     - Reset is asserted with bursts outstanding. RREADY stays high in reset,
       and read beats from before the reset are later parsed as the next
       list's descriptors.
     - data corruption
     - RREADY is low in reset, and the read fabric is reset with the block.
     - axi.reset_bursts_outstanding, top.reset_mid_load
   * - R16
     - A quiesced list holds headers while a short view is open and the next
       header waits on the link. TVALID stays high, so the idle timeout never
       runs, the view never ends and the write pass never starts.
     - hang
     - A waiting header pads a short view even while headers are held.
     - protocol.quiesce_pads_short_view; model fault hold_blocks_padding
   * - R17
     - At the default build a coefficient bank is built from 64-bit macros
       that hold two 24-bit words a line, and the word was picked by the
       group's low bit. Group 5 is loaded while group 4 is live, so the
       loader writes a line in the cycle a lane reads it. The macro gives no
       read data for that case, and the lane can take a wrong coefficient.
     - data corruption
     - The row's low bit picks the word of a line, so a line never holds two
       groups. The wrapper asserts that no macro line is read and written in
       one cycle.
     - loader.partner_group_under_traffic,
       macros.partner_group_under_traffic (its line assertion fires on the
       old layout)
   * - L1
     - Charge sharing is on in view N and off in view N + 1, by a commit or
       because view N + 1 has ROW_PIXELS above ROW_MAX. View N's last row is
       still held in the neighbour unit when view N + 1's first pixel takes
       the short path, leaves first and is emitted inside view N.
     - data corruption
     - Pixels leave the neighbour unit in arrival order. A pixel of a view
       with the mode off takes the short path only when the unit holds no
       pixel, and otherwise waits behind the held pixels.
     - neighbour.mode_change_between_views, neighbour.row_wide,
       neighbour.last_row_flush, unit.neighbour.mode_changes
   * - L2
     - A list that loads AIR commits at header N + 1 while the last row of
       view N is still upstream of the log unit. Clearing the drift
       estimates at the commit changes the offset in the middle of view N.
       With the queues full, the last reference pixel of view N updates the
       estimate after the first pixel of view N + 1 has copied it, and with
       an idle gap before, so the same input gives two outputs.
     - data corruption, model mismatch
     - Updates, the clear and the copy are made at the offset-subtract stage
       in pixel order. The first pixel of a view waits there until every
       earlier update has been applied, clears the estimates if its view is
       the first of an epoch whose list loaded AIR, and then copies them.
     - drift.air_reload_under_traffic, drift.back_to_back,
       drift.mode_toggle_backpressure, drift.register_reads, unit.air_drift
       (start_behind_updates)
   * - L3
     - List A after reset loads every table with pile-up correction off and
       no PILEUP table, and commits. List B enables pile-up correction and
       loads only AIR. B commits, and every pixel after it reads a PILEUP
       copy that was never written.
     - data corruption
     - Each copy of every table has a loaded bit, read in LOADED. A list
       whose commit would select a PILEUP copy that is not loaded while
       pile-up correction is on is refused with MODE_TABLE (code 12).
     - pileup.refused_list, pileup.loaded_copies, soak.pileup
   * - L4
     - Raw counts (40000, 300, 50, 10) with a spill that makes the corrected
       count of bin 1 negative, or a raw 65,000 below SAT_LEVEL that a spill
       lifts past 16 bits, which the 17-bit zero-extended operand of the gain
       product reads wrong. Neither case sets a flag.
     - data corruption
     - The pile-up corrected count is clamped to the 16-bit range. A clamp at
       the top marks the bin SATURATED, and a corrected count of 0 marks it
       STARVED.
     - pileup.spill_clamps, unit.rate_corr.pileup_clamps,
       unit.rate_corr.pileup_signed_fractions
   * - L3
     - The same list check with binning. List A after reset loads every table
       with binning off and commits. List B turns binning on and loads only
       BAD. B commits, and every block reads AIR and MAP entries laid out for
       pixels, so block k takes the air reference and group of pixel k.
     - data corruption
     - A list whose captured MODES.BINNING differs from the active epoch's is
       refused with MODE_TABLE unless it loads both AIR and MAP.
     - binning.refused_list, soak.binning
   * - L5
     - Binning on, ROW_PIXELS 64 and 4,000 pixels a view. The last row holds
       32 pixels, so 16 blocks of the last block row have no member in the
       view. Taken as blocks without good members, they go to the replacer
       and leave with copied values flagged REPLACED. If the in-flight count
       of the epoch falls by the members of each block formed and such blocks
       are not counted, it does not return to zero once the view has left.
       STATUS.IN_FLIGHT stays set, and the next list is held for ever waiting
       for the old epoch to drain.
     - data corruption, hang
     - Positions past the view count as padded members, so a block with no
       member in the view is PADDED and a beat of zeros. A block formed
       changes its epoch's in-flight count by 1 minus the number of its
       members that are pixels of the view, and the blocks with no member
       left to arrive are formed after the view's last pixel.
     - binning.view_4000, binning.view_ends, unit.neighbour
       (binning_shapes)
   * - C1
     - Compression and binning on, views of 256 pixels. View N + 1 samples ROW_PIXELS 128 at its
       header, so it is ROW_WIDE and runs unbinned in rows of 128, and software writes 64 for
       view N + 2 about 900 cycles before the first beat of N + 1 reaches the compressor. A
       compressor that reads ROW_PIXELS codes N + 1 in rows of 32, predicts pixel 32 from pixel
       0 and every later row start from the wrong pixel.
     - data corruption, model mismatch
     - The compressor reads neither ROW_PIXELS nor PIXELS_PER_VIEW. Each pixel carries the row
       end of the output geometry from the packer, and the compressor counts the pixels itself.
     - compress.row_pixels_rewrite
   * - C2
     - A truncated view of 3,000 beats gives 4,096 pixels, 1,096 of them pads with residual 0,
       so k falls to 0. When the last code ends at bit 12 of its beat, the 44 zero bits after it
       decode as 11 more pixels without PADDED. The trailer's received count does not give the
       pixel count, and nothing in the stream gives the row length.
     - data corruption at a decoder that has only the stream
     - The last data beat carries a 32-bit view field (the output pixel count and the length of
       the first row), in one more beat when fewer than 32 bits are free.
     - compress.short_views, compress.free_bits (0, 31, 32 and 33 free bits),
       compress.with_binning, compress.binning_odd_rows
   * - C3
     - A ROW_WIDE view in an epoch with binning on runs unbinned and reads AIR and MAP by
       physical index while both tables hold the block layout. Its pixels carry no flag.
     - lesser
     - No change. The trailer summary marks the view ROW_WIDE and IRQ_STATUS.ROW_WIDE is set,
       and a receiver drops such a view.
     - binning.row_wide, neighbour.row_wide, compress.row_pixels_rewrite (a compressed ROW_WIDE
       view between binned ones)
