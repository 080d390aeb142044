Formal proofs
=============

We prove with SymbiYosys the properties that simulation finds hardest to reach: the conflict-free
rotation, in-order delivery, nothing lost or duplicated, exclusive ownership of the calibration
tables and progress within a bound. ``make formal`` runs every ``formal/*/*.sby`` file and fails
on any proof that fails or does not finish. Each harness but that of the compressor reads the
RTL with ``SYNTHESIS`` defined, so the concurrent assertions at the end of each module are left out, and states the
same rules as immediate assertions, because Yosys proves nothing else. Every property of the
pixel path and the loader is also written as a concurrent assertion at the end of the module it
speaks of, so every simulation checks it too.

The proofs run at small sizes, where a counter or a queue still has all its states but the state
space stays within reach. A proof marked unbounded is closed by k-induction (the ``smtbmc``
engine) or by property-directed reachability (``abc pdr``). Every induction proof carries helper
invariants that tie the harness's own bookkeeping to the registers of the RTL, and these are
proved with the properties.

Proofs
------

Run times are the wall-clock seconds of each task in one ``make -j3 formal`` run on the shared
eight-core machine, with other jobs beside it (load average 7 to 11). SymbiYosys runs the tasks
of one job side by side.

On commit 1c46f21, ``make formal`` (67 jobs) passed under ``.ci/run`` in 649 s on eight cores and
2,110 s on two. The 14 jobs of ``make formal-long`` all gave their expected result on that
commit (the ``table_copy`` control task fails, as it must), ``rate_corr_change.prove`` in 971 s
and ``table_copy_wide.bins4`` in 412 s of process time.

.. list-table::
   :header-rows: 1

   * - Job
     - Units
     - Properties
     - Size
     - Engine, depth
     - Time (s)
   * - ``rotator_lanes4``, ``rotator_lanes8``
     - pmd_rotator
     - the request butterfly is a bijection at every phase, the response butterfly is its
       inverse, and lane l reaches bank (l + phase) mod LANES
     - LANES 4 and 8
     - smtbmc, induction depth 1, unbounded
     - 1
   * - ``lane_start`` (lanes4, lanes8)
     - pmd_horner_array, pmd_horner_lane
     - a lane starts a pixel only on its own phase, and no two lanes address one bank in a cycle
     - LANES 4 and 8
     - abc pdr, unbounded
     - 19 and 57
   * - ``ingress`` (bins2, bins3, bins4, default)
     - pmd_ingress
     - each accepted header yields exactly PIXELS_PER_VIEW pixel or pad emissions and then one
       view record; nothing is emitted outside an open view; cut, orphan and flux beats are
       never emitted; the record counts only the view's own beats, so the next view's first
       pixel is never counted in it; TRUNCATED and OVERLONG follow pads and cuts; outputs are
       held while stalled
     - PIXELS_MAX 256 at BINS 2, 3 and 4, and the default build
     - smtbmc, induction depth 1, unbounded
     - 9 to 20
   * - ``out_pack``
     - pmd_out_pack
     - pixel beats leave in sequence order, each result leaves exactly once, no result
       overwrites an occupied reorder entry, a trailer follows exactly PIXELS_PER_VIEW pixel
       beats of its view, and output data is stable while TVALID is high and TREADY low
     - LANES 4, BINS 2, PIXELS_MAX 256
     - smtbmc, induction depth 2, unbounded
     - 7
   * - ``credits``
     - pmd_distrib, pmd_horner_array, pmd_out_pack
     - free credits plus pixels in lanes plus occupied reorder entries plus the pixel beat on the
       output equal 2 x LANES in every cycle, and no pixel issues without a credit
     - LANES 4, BINS 2, MAX_DEGREE 2, PIXELS_MAX 256, GROUPS 4
     - smtbmc, induction depth 2, unbounded
     - 57
   * - ``progress``
     - pmd_distrib, pmd_horner_array, pmd_out_pack
     - with TREADY high, a pixel leaves at most ROUNDS(MAX_DEGREE) x LANES + 4 x LANES +
       COEF_LATENCY + 7 cycles after its issue to a lane
     - as ``credits``
     - smtbmc, induction depth 2, unbounded
     - 72
   * - ``input_wait``
     - pmd_distrib, pmd_horner_array, pmd_out_pack
     - with TREADY high, a pixel is issued to a lane at most MAP_LATENCY + 4 x (ROUNDS(MAX_DEGREE)
       x LANES + COEF_LATENCY + 8) cycles after it enters the distributor, with four pixels of
       queue at most ahead of it
     - as ``credits``
     - smtbmc, induction depth 2, unbounded
     - 52
   * - ``loader`` (prove)
     - pmd_cal_loader, pmd_cal_fetch, pmd_cal_sink, pmd_cal_groups
     - at most four bursts outstanding; every AR is at most 16 beats, crosses no 4 KB page and
       is held until ARREADY; each image ends with as many beats received as requested; no beat
       arrives outside a run; after an error the drain issues no AR and ends within two cycles
       of its last owed beat with nothing owed; a list with MODES.PILEUP set raises LOAD_DONE
       only when the PILEUP copy that the new epoch would select is loaded (or, in a verify pass,
       has matched its CRC in the list), and reports MODE_TABLE only when it is not
     - GROUPS 4, PIXELS_MAX 256
     - smtbmc, induction depth 1, unbounded
     - 10
   * - ``view_seq`` (prove, loader)
     - pmd_view_seq, alone and with the real loader
     - no RATE, AIR, BAD, MAP or PILEUP copy is written while an epoch that selects it is
       active or has a pixel in flight; a group of the active map is written only in the
       quiesced mode with no view active and no pixel in flight; the active epoch changes only
       between views; the first commit after reset has loaded every table; a held START is
       captured one cycle after the last of the old epoch's pixels has left, once the loader is
       idle and no commit is pending
     - GROUPS 4, PIXELS_MAX 256
     - smtbmc, induction depth 1, unbounded
     - 3 and 18
   * - ``view_seq`` (prove, loader), refused list
     - pmd_view_seq, alone and with the real loader
     - from a START to the cycle after its list ends in an error (MODE_TABLE or any other), the
       active epoch, the selects and group masks of both epochs, the active epoch's parameters
       and CALIBRATED stay as they were at the START, and no commit is pending. Only LOST
       clears CALIBRATED. The other epoch's parameters hold the staged values captured at the
       START, and a commit becomes pending only in the cycle after LOAD_DONE.
     - GROUPS 4, PIXELS_MAX 256
     - smtbmc, induction depth 1, unbounded
     - in the runs of the row above
   * - ``view_seq`` (loader), PILEUP copy of an epoch
     - pmd_view_seq with the real loader
     - a pending commit whose parameters enable pile-up installs a PILEUP copy whose loaded bit
       is set, and every epoch with pile-up that is active or has a pixel in flight selects a
       loaded PILEUP copy
     - GROUPS 4, PIXELS_MAX 256, BINS 4
     - smtbmc, induction depth 1, unbounded
     - in the ``loader`` run of ``view_seq``
   * - ``table_copy`` (bins2, control) and ``table_copy_wide`` (bins4), both in
       ``formal/table_copy/long`` and outside CI
     - pmd_rate_corr, pmd_neighbour, pmd_log_norm, pmd_coef_store
     - in every state the next state and the outputs of the four units are the same whether
       the copy bit of a write to a table without copies (COEF or an unused code) is kept or
       cleared; the control task inverts the copy bit of the tables with copies and must fail
     - LANES 4, PIXELS_MAX 256, BINS 2 and 4
     - abc SAT sweeping, then pdr (control smtbmc), one step, unbounded
     - 332 and 139, and 1,251 for bins4
   * - ``rate_corr_progress`` (prove_off, prove_on, covers)
     - pmd_rate_corr
     - with the output stalled at most R cycles in a row, a held input waits at most 4 cycles
       for its handshake and a pixel leaves at most 15 cycles after it with pile-up correction
       off (5 and 19 with it on for every pixel), and pixels leave in order; each bound is
       reached by a cover task
     - BINS 2, PIXELS_MAX 256, R = 3
     - abc pdr, unbounded
     - 109 and 145
   * - ``rate_corr_progress`` (prove_change)
     - pmd_rate_corr
     - with the pile-up mode chosen freely for every pixel, an input wait of at most 9 cycles and
       pixels in order; the latency is left to ``rate_corr_change``
     - as ``rate_corr_progress``
     - abc pdr, unbounded
     - 239
   * - ``rate_corr_change`` (``formal/front/long``, outside CI)
     - pmd_rate_corr
     - as ``rate_corr_progress``, with the pile-up mode chosen freely for every pixel: an input
       wait of at most 9 cycles and a latency of at most 21
     - as ``rate_corr_progress``
     - abc pdr, unbounded
     - about 2,340 (39 CPU minutes)
   * - ``log_norm_progress``
     - pmd_log_norm with pmd_log_unit
     - as ``rate_corr_progress``, with an input wait of at most 2R + 1 cycles (a view's first
       pixel included) and a latency of at most 4R + 3 cycles, proved once with charge sharing
       off and once with it on for every pixel (tasks ``prove_off`` and ``prove_on``)
     - as ``rate_corr_progress``
     - abc pdr, unbounded
     - 245 and 503
   * - ``log_norm_progress`` (prove_change)
     - pmd_log_norm with pmd_log_unit
     - with the charge-sharing mode chosen with each view's first pixel, an input wait of at most
       3R + 2 cycles (11 at R = 3); latency and order are not part of this task
     - as ``rate_corr_progress``
     - abc pdr, unbounded
     - 39
   * - ``badpix_progress``
     - pmd_badpix
     - as ``rate_corr_progress``, with an input wait of at most R cycles and a latency of at
       most 3R + 3 cycles, not counting the cycles in which a bad pixel inside a row waits for
       its right neighbour
     - as ``rate_corr_progress``
     - abc pdr, unbounded
     - 14
   * - ``neighbour`` (reads, order)
     - pmd_neighbour
     - the i-th pixel out is the i-th pixel in (index, row end, view first and last, epoch,
       flags and starved bits of a watched pixel), no pixel leaves that has not entered, at most
       3 x ROW_MAX + 6 pixels are inside, and every line-buffer and payload read finds an entry
       that the reading view wrote
     - ROW_MAX 4, BINS 2, LANES 4, PIXELS_MAX 256, R = 3
     - smtbmc, induction depth 2, unbounded
     - 22 and 29
   * - ``neighbour`` (output)
     - pmd_neighbour
     - the properties of ``neighbour`` (order), and a stalled output pixel is held with all its
       fields until its handshake, every output pixel is one unbinned member, and the i-th pixel
       out has the wide bit of the i-th pixel in
     - as ``neighbour``, with output stalls of any length
     - smtbmc, induction depth 2, unbounded
     - 38
   * - ``neighbour_progress`` (progress, progress_r7)
     - pmd_neighbour
     - with the output stalled at most R cycles in a row, an input waits at most 4 x ROW_MAX +
       12 + (2 x ROW_MAX + 4) x R cycles and a pixel leaves at most 8 x ROW_MAX + 16 + 4 x
       ROW_MAX x R cycles after it is due, whatever the charge-sharing mode of each view: 64 and
       96 cycles at R = 3, and 112 and 160 at R = 7
     - as ``neighbour``, with R = 3 and R = 7
     - smtbmc, induction depth 2, unbounded
     - 39 and 51
   * - ``neighbour_release`` (release)
     - pmd_neighbour
     - counted in cycles with the output ready, a pixel with charge sharing leaves at most 9
       cycles after the handshake that made it due, or at most 6 cycles after the output
       handshake before it if that is later
     - as ``neighbour``, R = 3
     - abc bmc3, bounded, depth 24
     - 50
   * - ``neighbour_release_proof`` (prove), in ``formal/neighbour/long`` and outside CI
     - pmd_neighbour
     - as ``neighbour_release`` (release), with every other check of the harness assumed
     - as ``neighbour``, R = 3
     - abc pdr, unbounded
     - 207 (204 CPU seconds)
   * - ``neighbour_release_proof`` (cover)
     - pmd_neighbour
     - as ``neighbour_release`` (release_cover), under the same assumptions, so that they are
       seen to leave both bounds reachable
     - as above
     - smtbmc cover, depth 30
     - 19
   * - ``neighbour_release`` (release_cover)
     - pmd_neighbour
     - a pixel leaves exactly 9 ready cycles after it was due, and one leaves past its 9 cycles
       exactly 6 ready cycles after the pixel before it
     - as above
     - smtbmc cover, depth 30
     - 7
   * - ``ingress_progress`` (bins2, bins4, default)
     - pmd_ingress
     - with the pixel output and the record output each stalled at most R cycles in a row, a
       pixel beat waits at most R cycles for its handshake, and any beat waits at most R + 2
       cycles for its handshake or for the next pixel or pad handed on, not counting the cycles
       in which the ingress is disabled or a header hold keeps a header. Both are also proved
       in the form that the simulation checks, against the current pixel stall and the longest
       stall seen so far.
     - PIXELS_MAX 256 at BINS 2 and 4, and the default build, R = 3
     - abc pdr, unbounded
     - 9 to 11
   * - ``binning`` (wait, wait_row8, wait_r5, wait_row8_r5, wait_r11), and
       ``binning_wait_row8_r11`` in ``formal/binning/long`` and outside CI
     - pmd_binning
     - with the output stalled at most R cycles in a row and the binning mode changing between
       views, an input pixel waits at most ROW_MAX / 2 + 2 + (ROW_MAX / 2 + 1) x R cycles for
       its handshake: 13, 19 and 37 at ROW_MAX 4 with R = 3, 5 and 11, and 21, 31 and 61 at
       ROW_MAX 8
     - BINS 2, ROW_MAX 4 with PIXELS_MAX 8 and ROW_MAX 8 with PIXELS_MAX 16, each at R = 3, 5
       and 11
     - abc pdr, unbounded
     - 2, 10, 3, 9 and 8, and 91 for ``binning_wait_row8_r11``
   * - ``binning_queue`` (order, order_row8)
     - pmd_binning
     - every beat leaves only once it is due and in the order in which beats become due: block
       (R, C) of a binned view with index R x BW + C, a row end exactly when C = BW - 1 and the
       view's last bit on block BW x BH - 1, an unbinned pixel with its own tag, and every beat
       with the epoch and binned bit of its view, so exactly one beat leaves for every block
     - BINS 2, R = 3, ROW_MAX 4 with PIXELS_MAX 8, and ROW_MAX 8 with PIXELS_MAX 16
     - smtbmc (bitwuzla), induction depth 2, unbounded
     - 4 and 11
   * - ``binning_queue`` (members, members_row8)
     - pmd_binning
     - the members that a block takes are exactly its frame positions inside the row and before
       the view's last pixel, except that the view's last pixel moves to its last block when that
       block has none, and the members of a view's blocks add up to its pixels, so every pixel of
       the view falls into exactly one block
     - as ``binning_queue`` (order)
     - smtbmc (bitwuzla), induction depth 2, unbounded
     - 5 and 17
   * - ``binning_queue`` (flight, flight_row8)
     - pmd_binning
     - the harness's in-flight count of each epoch is never negative and, when a view's last
       beat leaves, equals the pixels of that epoch taken since the view's last pixel
     - as ``binning_queue`` (order)
     - smtbmc (bitwuzla), induction depth 2, unbounded
     - 15 and 43
   * - ``binning_queue`` (latency, latency_row8, latency_r5, latency_row8_r5, latency_r11,
       latency_row8_r11)
     - pmd_binning
     - with the output stalled at most R cycles in a row and the binning mode changing between
       views, a beat leaves at most ROW_MAX / 2 + 3 + (ROW_MAX / 2 + 4) x R cycles after it is
       due: 23, 35 and 71 at ROW_MAX 4 with R = 3, 5 and 11, and 31, 47 and 95 at ROW_MAX 8
     - as ``binning_queue`` (order), each size at R = 3, 5 and 11
     - smtbmc (bitwuzla), induction depth 2, unbounded
     - 5, 12, 5, 13, 5 and 12
   * - ``binning_queue`` (order_free, members_free)
     - pmd_binning
     - the properties of ``binning_queue`` (order) and (members), with the data words, the
       sequence number, every field of an input pixel that no stream rule sets and the
       parameters but the BINNING bit free in every cycle, except that the pixel is one unbinned
       member
     - ROW_MAX 4, PIXELS_MAX 256, BINS 2, R = 3
     - smtbmc (bitwuzla), induction depth 2, unbounded
     - 5 and 10
   * - ``binning_queue`` (cover)
     - pmd_binning
     - the last block of the worked example of the specification (W = 3, PPV = 7) leaves with
       the view's last pixel as its one member, a block with no member leaves, and six beats are
       due at once (four places and two flush blocks)
     - ROW_MAX 4, PIXELS_MAX 8, BINS 2, R = 3
     - smtbmc cover, depth 30
     - 62
   * - pair of the neighbour and binning units, by composition
     - pmd_neighbour and pmd_binning, the neighbour's output feeding the binning unit
     - blocks and pixels leave the pair in the order of ``binning_queue`` (order), with the
       members of ``binning_queue`` (members), for views of every length up to PIXELS_MAX, so
       exactly one beat leaves for every block
     - ROW_MAX 4, PIXELS_MAX 256, BINS 2, R = 3 at the binning unit's output
     - ``neighbour`` (order, output) and ``binning_queue`` (order_free, members_free), unbounded
     - in their rows
   * - ``binning_pair`` (order, cover), in ``formal/binning/long`` and outside CI
     - pmd_neighbour and pmd_binning in one model, the neighbour's output feeding the binning
       unit
     - beats leave the pair view by view in input order, each view's beats with consecutive
       indices from 0, the view's epoch and binned bit, a binned view's row ends at C = BW - 1
       and its last bit on block BW x BH - 1, so every block leaves exactly once; the cover
       task reaches a binned view of four blocks that leaves completely
     - ROW_MAX 4, PIXELS_MAX 256, BINS 2, R = 3
     - smtbmc (bitwuzla), bounded, depth 14; cover (yices), depth 24
     - 141 and 235
   * - ``binning`` (cover)
     - pmd_binning
     - the worked example of the specification (W = 3, PPV = 7) leaves completely, a view of
       W = 1 and PPV = 5 leaves with the next view already inside, and the in-flight count of
       the epoch of a view of W = 3 and PPV = 1 is one while its block past the view is still
       to leave
     - ROW_MAX 4, PIXELS_MAX 8, BINS 2, R = 3
     - smtbmc cover, depth 30
     - 3
   * - ``binning_owed``, ``binning_owed_row8``
     - pmd_binning
     - while a binned view whose last pixel has entered still has its last beat inside the unit,
       the harness's in-flight count of the view's epoch is not zero
     - BINS 2, R = 3, ROW_MAX 4 with PIXELS_MAX 8, and ROW_MAX 8 with PIXELS_MAX 16
     - smtbmc, induction depth 4, unbounded
     - 66 and 119
   * - front-end progress (cover tasks)
     - as above
     - each wait and latency bound above is reached exactly
     - as above
     - smtbmc cover, depth 30
     - 15 to 127
   * - ``ingress_progress`` (cover tasks)
     - as above
     - both bounds are reached exactly
     - BINS 2 and 4
     - smtbmc cover, depth 20
     - 13 and 14
   * - ``neighbour`` (cover)
     - as above
     - 2 x ROW_MAX pixels inside, a flush read while the next view enters, a watched pixel
       released after its window is full, an input wait of 12 cycles and a latency of 12 cycles
       after due
     - as above
     - smtbmc cover, depth 20
     - 6
   * - ``ingress``, ``loader``, ``view_seq`` (cover tasks)
     - as above
     - every checked case is reachable (views with pads and cuts, four bursts outstanding, a
       drain with three bursts, an epoch change during a view, a live-group write, a PILEUP write
       to each copy while the active epoch has pixels in flight, a list refused while a view
       runs, a PILEUP write and a MODE_TABLE refusal by the loader)
     - as above
     - smtbmc cover, depth 20 to 30
     - 6 to 37

``make -j3 formal`` took 563 s (9.4 min) in all, most of it the ``prove_on`` task of
``log_norm_progress``. The ``table_copy`` tasks and the ``prove_change`` tasks of
``rate_corr_progress`` and ``log_norm_progress`` were added after that run and were timed one at a
time on one core of the same machine, as were the ``table_copy_wide`` tasks. The ``table_copy`` tasks run in ``make formal-long``
because their 471 s of one core would lengthen CI on two cores, and the mutant row that they
support (M52) is resolved by its own miter in CI. Most of the time of a ``table_copy`` task goes to the model build of the miter, not
to the proof.

The ``binning``, ``binning_queue`` and ``binning_owed`` tasks were added later.
``binning_owed_row8`` and ``binning_wait_row8_r11`` run in ``make formal-long``, because their
times would lengthen CI.

The neighbour and binning jobs were timed again after their harnesses began to take the input
stream and its rules from one include (``formal/neighbour/pmd_pixel_env.svh``, and
``formal/binning/pmd_binning_env.svh`` for the two harnesses of the binning unit alone). Each ran
by its own target, two at a time beside other jobs of the machine, and each gave the result it gave
before. ``neighbour`` (output), ``binning_queue`` (order_free, members_free) and
``neighbour_release_proof`` were first run then. The binning unit's jobs ran once more after the
parameters became free in ``order_free`` and ``members_free``, and again, two at a time by their
own targets, after the wait and latency tasks gained R = 5 and R = 11. The rows give the wall
seconds of the last run of each job.

The neighbour proofs close by induction because the harness follows every pixel that the unit
holds. It keeps the input position of the window sequencer, the flush in progress, the number
of pixels still owed an emitting step, the age of the view that wrote each line-buffer and
payload entry, and the place of the watched pixel (lookahead register, step, payload buffer,
read data, window, result slot or output register) with its rank among the pixels ahead. The
progress proofs add a potential for the lookahead pixel and for the watched pixel, a bound on
the cycles each still needs, which drops by at least one in every cycle: an output stall uses
up the stall allowance, an output handshake moves every pixel behind it up one place, and a
cycle without an output pixel always issues, writes or lands a step. The proof then needs only
that the potential fits within the bound when the wait starts or the pixel becomes due.

The ``neighbour_release_proof`` job proves the release deadline without a bound. It reads the
harness of the other neighbour tasks with every check enabled, and its script turns every assertion
but the deadline into an assumption (``chformal -assert2assume``). The ``reads``, ``order`` and
``progress`` tasks prove each of those checks at the same size and under the same environment, so
they hold in every reachable state and the assumptions remove no trace that the environment allows.
The job's cover task reaches the 9-cycle delay at step 11 and the 6-cycle gap at step 15 under the
same assumptions, as the plain cover task does. With the place and rank of the watched pixel and
its potential given, pdr closes the proof, so no invariant on the ready cycles had to be written by
hand. Without them, pdr had run for 20 minutes at ROW_MAX 4 without an answer, and at ROW_MAX 2
(PIXELS_MAX 128) it had proved 105 of the harness's 112 checks after 8 minutes, neither the
deadline nor the rank checks among them, when it was stopped. CI keeps the bounded check at depth
24, because the proof took 182 and 204 CPU seconds in two runs.

The pair of the neighbour unit and the binning unit is proved by composition, because the two
units in one model are out of reach of induction and a bounded check stops near depth 14. The
steps are these:

* ``neighbour`` (order) and (output) prove that the i-th pixel out of the neighbour unit carries
  the index, row end, view first and last bits, epoch, flags, starved bits, row length and wide
  bit of the i-th pixel in, that a stalled output pixel is held with all its fields, and that
  every output pixel is one unbinned member. The output task allows output stalls of any length
  (STALL_MAX 16 against a four-bit run counter), because in the pair the binning unit's ready
  sets them.
* ``binning_queue`` (order_free) and (members_free) prove the binning unit's order and members at
  the same size for every input stream that the binning harness draws, with the fields that no
  stream rule sets (data words, sequence number, flux, air reference, drift clear, correct bit,
  starved bits and bad bit) and the parameters but the BINNING bit (DRIFT.LEFT and DRIFT.RIGHT
  among them) free in every cycle.
* The stream that the binning unit sees in the pair is therefore one that its harness allows. It
  is the pair's input stream, with the same view shapes, held until its handshake, and the
  fields that the harness leaves free may hold any value. The pair's rule on the modes, which
  holds them while any view is inside the pair, implies the binning harness's rule, and both
  hold reset in the first cycle only.

The last step is reasoning over the four proofs, not a proof in one model. ``binning_pair`` keeps
the check in one model, bounded at depth 14.

The ``binning`` harness of the wait and cover tasks follows one view, chosen freely at its
first pixel, from its input to its last beat. It counts the views that entered before it and have
not yet ended at the output, so the beats of the watched view are those that leave once that
count is zero. For each of them it keeps the index it expects, the block column and the frame
position of the block's first member, and from these the members that lie inside the frame and
before the view's last pixel. Its in-flight count per epoch adds one for every pixel taken, the
unit's merge delta and minus one for every beat out.

The ``binning_queue`` proofs close by induction because their harness keeps a queue of every
beat that is due, in the order in which beats become due, built from the input stream and the
block geometry alone: an unbinned pixel at its handshake, a block at the handshake of the pixel
in an odd row that closes its column pair, and every block still open at the handshake of the
view's last pixel. Each entry holds the beat's index, row end and last bits, epoch and binned
bit, the tag of an unbinned pixel, the pixels of the view that a block absorbs, the pixels of
the view in the blocks before it, and the pixels of the epoch taken up to the view's last pixel.
A block absorbs its frame positions that lie before the view's last pixel. When the view's last
block has none of them, the harness moves the view's last pixel from the block that holds it to
the last block, as the specification does. The harness lists the beats that the unit holds in
output order (output register, skid from its read pointer, block register, sum stage, and the
flush blocks still to issue with their members read from the row RAM) and asserts that there
are as many as the queue holds and that each matches its entry. For a view that owes blocks, the
flush block that holds the last pixel counts one member less than its row RAM entry and the
last flush block counts one. Helper invariants tie the input position to the unit's column and
row parity, pair, last pair, block index and epoch, the owed bit of a flush to its last block
column with a row RAM entry, the member counts in the row RAM to the open block row, the queue's
entries of one view to one another, and the in-flight count to the members of the due beats and
of the open blocks.

The latency task follows one due beat, chosen freely among those that become due in a cycle, by
its place in output order. For every due beat the harness computes the latest cycle from now in
which it can leave. The output register leaves within R - S cycles, where S counts its stalls
so far, and every later beat within R + 1 cycles of the one before or R cycles after it is
loaded. A beat in the block register lands now, one in the sum stage in the next cycle, and a
flush block two cycles after its issue, which comes one cycle after the flush block before and
once an output has freed a place. The harness asserts that the watched beat's age plus its
leaving time stays below the bound, and this is proved with the other invariants.

The ``binning_owed`` proofs count, per epoch, the binned views whose last pixel has entered and
whose last beat has not left. They close by induction with helper invariants that read the
unit's registers by name. The count of each epoch equals the pixels that the unit holds for it:
1 - delta for each block and 1 for each pixel past the sum stage, the pixels that the block in
the sum stage absorbs, the open pair, the row RAM entries still to be read and the last pixel
held over a flush. Each counted view has a flush in progress or its last beat inside, and that
part of the count is at least one. The remaining helpers tie the unit's row position to the
harness's, bound the skid and the places, and keep every merge delta between -3 and 1 and every
pending row RAM entry at one or two members. Without the helpers, pdr ran for 13 minutes at
ROW_MAX 4 without an answer.

The ``table_copy`` proof compares two builds of one harness that holds the four units on the
table write bus, one that passes every copy bit on and one that clears the copy bit of a write to
a table without copies. After elaboration each build has every register and every word of the
flop RAMs cut into a free input, its value, and an output, its next value, so both are
combinational and share all their free inputs, register values included. A miter asserts that
every output and every next value agree. As that holds for every register value, the units take
the same path from any start state, whatever the copy bit of such a write. The harness holds
the reset inactive, because a reset loads only constants and no logic reads it otherwise. SAT
sweeping merges the logic that the two builds share, and the rest, the write decode of the RAM
words, is left to pdr.

Air-drift tracking
------------------

The drift rules are stated at three boundaries. The drift unit is proved against a model of the
estimate, the log stage is checked against the reference and clear bits of its input pixels, and
the view sequencer is proved against the commits that it makes. The rules that the drift unit's
proof takes as its environment are checked at the log stage. The log stage's own environment is
listed below, and only part of it is proved upstream. The reference and clear bits of every pixel
are proved at the ingress by the ``ingress`` job (the ``dut.pix_data.air_reference`` and
``dut.pix_data.drift_clear`` assertions of ``formal/ingress/pmd_ingress_formal.sv``). Times are
the process seconds of each task, run one or two at a time on the shared machine.

.. list-table::
   :header-rows: 1

   * - Job
     - Boundary and harness
     - Properties
     - Size
     - Engine, depth
     - CPU (s)
   * - ``air_drift`` (bins2, bins4)
     - pmd_air_drift, ``formal/drift/pmd_air_drift_formal.sv``
     - every estimate equals a model of the rule (d + (((v << 16) - d) >>> DRIFT.SHIFT) at each
       update, 0 at a start that clears) from the second cycle after an update is handed over,
       and keeps its old value in the cycle between, so an update retires within one cycle; the
       rule's value always fits 43 bits; a start is ready exactly when no update is unapplied;
       the offsets are 0 after a start that clears and copies, d >>> 16 of the model after a copy
       otherwise, and change at no other time
     - BINS 2 and 4, full widths
     - smtbmc (bitwuzla), induction depth 3, unbounded
     - 4 and 8
   * - ``air_drift`` (cover)
     - as above
     - a copy of estimates that are not 0, a start taken after waiting, and an update with
       DRIFT.SHIFT 0 and v below 0
     - BINS 2
     - smtbmc cover, depth 12
     - 0
   * - ``view_seq_drift`` (prove, cover)
     - pmd_view_seq, ``formal/drift/pmd_view_seq_drift_formal.sv``
     - an accepted header carries the drift clear exactly when a commit whose list loaded AIR took
       effect after the header before it, up to and including its own edge; the cover task
       reaches a clear from an earlier commit, one from a commit in the header's edge, and a
       commit without AIR that does not clear
     - GROUPS 4, PIXELS_MAX 256
     - smtbmc (bitwuzla), induction depth 1, unbounded; cover (yices), depth 24
     - 0 and 0
   * - ``log_norm_drift`` (bmc_off, bmc_change)
     - pmd_log_norm with pmd_log_unit and pmd_air_drift,
       ``formal/front/pmd_log_norm_drift_formal.sv``
     - the log stage keeps the drift unit's environment (no update beside a start, no bin updated
       in two cycles in a row, a start held with its bits until taken); every start is marked by
       a view's first pixel that clears or whose epoch has drift on, carries that pixel's clear
       bit and drift mode, and is taken only after the last bin of every earlier pixel has left
       the subtract stage; a view's first bin leaves only after its own start; a bin updates only
       for a reference pixel whose epoch has MODES.DRIFT set, that is not bad, PADDED or
       SATURATED, not a block short of a member, and whose bin is not starved, at most once a
       bin and never before its view's start; without charge sharing every such bin updates;
       the first bin of a view is held for at most two cycles in a row. bmc_off has charge
       sharing off, bmc_change chooses it with each view's first pixel
     - BINS 2, R = 3
     - smtbmc (bitwuzla), bounded, depth 17
     - 11 and 22
   * - ``log_norm_drift`` (cover)
     - as above, mode chosen view by view
     - a first bin held for two cycles (step 16), a start that clears and copies (step 8), and a
       reference pixel that updates after its view's start (step 10)
     - BINS 2, R = 3
     - smtbmc cover, depth 30
     - 3
   * - ``log_norm_drift_deep`` (bmc_off, bmc_change), in ``formal/front/long`` and outside CI
     - as ``log_norm_drift``
     - as ``log_norm_drift``
     - BINS 2, R = 3
     - smtbmc (bitwuzla), bounded, depth 22 and 20
     - 103 and 128
   * - ``log_norm_drift_progress`` (prove_off, prove_on, prove_change), in ``formal/front/long``
       and outside CI
     - the ``log_norm_progress`` harness with free reference and clear bits (``DRIFT=1``)
     - the properties of ``log_norm_progress`` with drift updates and clears: an input wait of at
       most 2R + 1 and a latency of at most 4R + 3 cycles and pixels in order with charge sharing
       off and on, and an input wait of at most 3R + 2 cycles with the mode chosen with each
       view's first pixel. The parameters, drift mode included, are free in every cycle.
     - BINS 2, R = 3
     - abc pdr, unbounded
     - 94, 319 and 122

Every property has a concurrent twin that every simulation checks. The drift unit's are
``a_update_exact``, ``a_update_only``, ``a_clear``, ``a_copy``, ``a_offsets_held``,
``a_ready_applied``, ``a_ready_idle`` and ``a_sum_fits``, and its environment is stated by
``a_update_bin``, ``a_update_spacing``, ``a_update_start`` and ``a_start_stable``. The log stage's
are ``drift_update_rule``, ``drift_update_all``, ``drift_start_marked``,
``drift_first_bin_started`` and ``drift_wait_bounded``, which follow each pixel's rule from its
first offer in a ring of 16 entries (``drift_rules_fit``). The view sequencer's is
``a_drift_clear_of_header``, which follows the commits at ``ev_commit_o`` as the harness does.
The ingress's are ``pixel_reference_column``, ``pixel_drift_clear`` and
``drift_clear_first_only``.

The drift environments are these:

* Reset is held only in the first cycle.
* At the drift unit, an update names a bin below BINS, never comes with a start, and never names
  the bin of the update in the cycle before. A start that is not ready is held with its clear and
  copy bits. Values and shifts are free. These rules are checked at the log stage, to the depth
  of ``log_norm_drift``.
* At the log stage, a pixel is held with all its fields until the handshake, and the output may be
  stalled for at most R = 3 cycles in a row. The drift clear bit is set only on a view's first
  pixel, as the ingress proof shows. A pixel of a view without binning has one member, and a
  block has at most four, with neither BAD nor PADDED when it has a good member and exactly one
  of them when it has none. The parameters of an epoch hold while a pixel of it waits at the
  input or is inside the stage, and are free otherwise, so the drift mode, DRIFT.SHIFT and the
  flux reference may change between any two views of different epochs and between views of one
  epoch with nothing inside. Counts, differences, gains, flux, flags, reference bits and table
  writes are free.
* At the view sequencer every input is free, the table bits of the loader included. The clear
  follows the AIR bit at the edge of each commit.

The drift proofs have these limits:

* The log stage's drift rules are checked to a bounded depth only: 17 cycles from reset in CI,
  and 22 cycles with charge sharing off and 20 with the mode chosen view by view in
  ``make formal-long``. The cover task first reaches the longest hold of a first bin at step 16,
  so only a few pixels pass the subtract stage within these depths. An
  unbounded proof was tried with abc pdr. On the properties of ``bmc_off`` it proved 5 of the 15
  assertions in 18 minutes and was stopped, and on those of ``bmc_change`` it proved none in
  9 minutes. No helper invariants were written for it.
* The log stage is checked at BINS 2 only, and the drift unit is proved at BINS 2 and 4.
* That every eligible bin updates is checked for pixels without charge sharing only. With charge
  sharing, a bin whose corrected level t is 0 is starved by the data path, which the harness does
  not follow, so only the rule in the other direction is checked there.
* The harnesses do not check the value that an update hands over or the offset that a bin
  subtracts. Those are checked in simulation against the model and ``DriftReference``.
* The reference and clear bits pass from the ingress through the rate corrector and the
  neighbour unit as payload, and the binning unit forms them again for blocks. No drift job
  proves that passage or the block's reference bit. The binning unit's assertions
  ``block_reference_column`` and ``block_drift_clear`` check it in simulation.
* In CI, the ``log_norm_progress`` tasks run with the reference and clear bits at 0. They cover
  copies, with the drift mode free in every cycle, but no update or clear. The tasks with
  updates and clears run in ``make formal-long``, because each takes over 90 CPU seconds.

Sinogram compression
--------------------

The compressor is proved against a harness that sees only its ports and a few of its registers,
``formal/compress/pmd_compress_formal.sv``. The harness follows every view from the handshake of
its first beat, which latches the view's mode, to the handshake of its trailer. It keeps the plain
beat or compressed trailer that the output register must hold, the code bits and data beats of
the open compressed view, one bit of one code chosen freely as the code enters the packer, and a
reference coder that predicts, maps and codes every compressed pixel from the input beats alone,
with a sum A for each material. Each task selects its checks with the ``CHECKS`` parameter.

Unlike the other harnesses, this one reads the RTL with ``SYNTHESIS`` undefined
(``read_slang -U SYNTHESIS``), so the 21 assertions of ``pmd_compress``, each a single
expression, are part of every proof. The ``order`` tasks prove them with the order checks under
pdr, and the ``rice`` tasks prove them again by k-induction with the order, stream and Rice checks
and helper invariants of the harness, which are proved with the properties, except
``a_pixel_wait``. Its wait counter is not bounded by those helpers, so the ``rice`` tasks take it
as an assumption, and the ``order`` and ``stall`` tasks prove it by pdr. The ``stream`` tasks
take them as assumptions (``chformal -assert2assume``) and close by k-induction with the stream
helpers alone, so they hold only while the ``order`` or ``rice`` tasks pass on the same text.

The jobs of ``formal/compress/compress.sby`` run in CI at MATERIALS 1 and 2, and each took under a
minute. The same tasks at MATERIALS 3, the default, run in ``make formal-long`` from
``formal/compress/long/compress_m3.sby``. Their ``order``, ``progress`` and ``stall`` tasks took
129 to 194 CPU seconds in three runs each, near the limit of a CI job, and the seven add about
600 CPU seconds. The times are the process seconds of each task in one ``make -j4`` run of
the 14 CI jobs and then one of the 7 long jobs, on commit 1180d95, on the shared machine with other
jobs beside it. The CI jobs took 71 s of wall time and the long jobs 175 s.

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Size
     - Engine, depth
     - CPU (s)
   * - ``compress.order_m1``, ``compress.order_m2``
     - The view's mode is that of its epoch at its first beat, as the RTL latches it. Every beat
       of a view without compression and every compressed trailer is offered from the edge after
       its input handshake, unchanged and held until its own handshake, and none is overwritten,
       so they leave once and in order. A compressed trailer leaves with summary bit 7 set. Every
       other beat is a data beat of the open compressed view with TLAST low. ``pixels_sent_o`` is
       1 at the handshake of a plain pixel beat, the harness's pixel count of the view at that of
       a compressed trailer and 0 otherwise. The 21 assertions of ``pmd_compress`` hold.
     - MATERIALS 1 and 2, PIXELS_MAX 8, TDATA 56 bits
     - abc pdr, unbounded
     - 14 and 29
   * - ``compress.stream_m1``, ``compress.stream_m2``
     - The packer's fill stays below W + 24. A bit of a code that enters the packer at stream
       position s (the lengths of the view's earlier codes plus its index in the code) leaves at
       TDATA bit s mod W of the view's data beat floor(s / W), before the view's trailer. A view
       of B code bits has exactly ceil((B + 32) / W) data beats. The last one carries
       {first row length, pixel count} in TDATA[W-1:W-32], both counted by the harness from the
       input beats and row ends, and every bit between the last code and the field is 0.
       COMPRESS_VIEW and COMPRESS_LENGTH hold the view number and B of the latest compressed
       trailer from the edge of its handshake. The order checks above hold too.
     - as ``order``
     - smtbmc (bitwuzla), induction depth 4, unbounded
     - 4 and 4
   * - ``compress.rice_m1``, ``compress.rice_m2``
     - Each material code carries the u of its material that the harness computes from the input
       beats (p = 0 at the view's first pixel, x of the first pixel of the row before at a row
       start, x of the pixel before otherwise). The RTL's A of that code equals the harness's
       (256 at the view's first pixel, A + u - (A >> 4) after each code of the material), and k
       is the leading one of A >> 4, or 0 when there is none, limited to 15. The flags code
       carries flag bits 0 to 6. Every code and length is the specification's code of its value
       (q ones, a zero and k low bits, an escape of 8 ones and u from q = 8, a flags code of 1 or
       8 bits) and enters the packer unchanged. The stream and order checks above hold too.
     - as ``order``
     - smtbmc (bitwuzla), induction depth 4, unbounded
     - 18 and 43
   * - ``compress.progress_m1``, ``compress.progress_m2``
     - with TREADY high in every cycle, a code in S2 enters the packer at the end of its first
       cycle there (N = 1), and a pixel beat is taken at the latest in the MATERIALS + 1st cycle
       in which it is offered
     - as ``order``
     - abc pdr, unbounded
     - 8 and 27
   * - ``compress.stall_m1``, ``compress.stall_m2``
     - with TREADY free, a code in S2 enters the packer in every cycle in which TREADY is high,
       and a pixel beat is taken at the latest in the MATERIALS + 2nd cycle with TREADY high in
       which it is offered
     - as ``order``
     - abc pdr, unbounded
     - 14 and 35
   * - ``compress.cover_m1``, ``compress.cover_m2``
     - a view field in the beat of the last code, one in its own beat after more than W - 32 code
       bits and one after codes that end on a beat boundary, a first row of one pixel, a plain
       trailer right after a plain pixel, a plain view and a compressed view each starting while
       a compressed trailer waits, an escape after a view's first pixel, a watched bit that leaves
       in the second data beat or later, a code held in S2 during a stall and a pixel that waits
       MATERIALS + 1 cycles with TREADY high (steps 2 to 11 at MATERIALS 1 and 2 to 13 at
       MATERIALS 2)
     - as ``order``
     - smtbmc cover (yices), depth 30
     - 2 and 2
   * - ``compress.cover_ready_m1``, ``compress.cover_ready_m2``
     - with TREADY high in every cycle, a pixel that waits MATERIALS cycles (steps 3 and 4)
     - as ``order``
     - smtbmc cover (yices), depth 30
     - 0 and 0
   * - ``compress_m3`` (order, stream, rice, progress, stall, cover, cover_ready), in
       ``formal/compress/long`` and outside CI
     - as the tasks above, with the cover steps 2 to 15 and 5
     - MATERIALS 3, PIXELS_MAX 64, TDATA 56 bits
     - as the tasks above
     - 156, 11, 106, 147, 163, 3 and 0

The pixel bounds of ``progress`` and ``stall`` are exact, because the cover tasks reach them. No
code waits in S2 in a cycle with TREADY high. The codes of a view are held out of the packer while
the compressed trailer before it waits, but S0 and S1 are held with them, so no code of the new
view reaches S2 before that trailer has left.

The ``stream`` and ``rice`` tasks close by induction because their helpers tie the harness to the
coder. The code bits entered equal the stream bits sent, on the output and in the packer. The
watched bit sits in the packer or the output register at its place. The codes still in S0, S1 and
S2 are those of the pixels in the reference coder's queue, and their positions give the type of
each code. The pixel in S0 is the last one queued, with its remaining materials and both
predictors rotated as the RTL rotates them. The sums rotate so that index 0 is the next material
into S2, and the RTL's own model of A holds the same sums by material. The trailer of a view that
has its field loaded is held at the input. While a compressed trailer waits, no code of the next
view has entered. The ``stream`` tasks lack the Rice helpers, so their induction fails on
``a_rice_sum`` without the assumed RTL assertions.

The environment of the compressor is written once, in ``formal/compress/pmd_compress_env.svh``,
and every task takes it:

* Reset is held only in the first cycle.
* An offered beat is held with its data and TLAST until its handshake, and a pixel beat also with
  its row end and epoch.
* Every view has 1 to PIXELS_MAX pixel beats before its trailer, so no trailer is the first beat
  of a view.
* Flag bit 7 of every pixel beat and summary bit 7 of every trailer are 0.
* The COMPRESS bits of both epochs, the row end and epoch of every beat and every data bit are
  free, also the bits that the beat table sets to 0. The specification holds the mode of an epoch
  while it has a view in flight and keeps the epoch of a view, so the harness allows more than
  the packer can send.
* TREADY is free, except in ``progress`` and ``cover_ready``, where it is high in every cycle.

Most properties have a simulation twin, either an assertion of ``pmd_compress`` or a check of
the unit test ``dv/unit/compress/test_compress.py``, which compares every output beat,
``pixels_sent_o``, the length registers, the view field and the decoded view with the reference
model.

.. list-table::
   :header-rows: 1

   * - Property
     - Twin
   * - plain beats and trailers unchanged, once and in order
     - ``a_plain_unchanged``, ``a_compressed_trailer``, ``a_axis_hold``, ``a_one_output_source``
   * - data beats only in an open compressed view
     - ``a_data_in_view``
   * - ``pixels_sent_o``
     - The unit test.
   * - packer fill, codes and zero bits
     - ``a_fill_bound``, ``a_packer_clean``, ``a_code_length``, ``a_code_clean``,
       ``a_trailer_complete``, ``a_plain_alone``
   * - place of every code bit, beat count, view field
     - The unit test (beats, field, beat count and decoding).
   * - A and k
     - ``a_rice_sum``, ``a_rice_k`` (with the RTL's own u)
   * - u, code and flags code from the input beats
     - The unit test.
   * - length registers
     - The unit test.
   * - progress bounds
     - ``a_code_enters``, ``a_pixel_wait``
   * - environment
     - ``a_flag_seven_clear`` (compressed views only), ``a_trailer_summary_clear``,
       ``a_pixel_count``, ``a_quiet_in_reset``, ``a_input_hold`` and ``a_view_has_pixel``

The compression proofs have these limits:

* They cover MATERIALS 1 and 2 at PIXELS_MAX 8 in CI, and MATERIALS 3 at PIXELS_MAX 64 in
  ``make formal-long``, all with TDATA 56 bits. PIXELS_MAX 4096 of the default build and the
  builds with TDATA wider than 56 bits (MATERIALS 4 and more) are not proved.
* The ``stream`` tasks assume the RTL's assertions, so they hold only together with the ``order``
  or ``rice`` tasks. The induction base case is 4 cycles deep. A fault that the base case does
  not reach shows up as a failed induction, which fails the job but gives no trace from reset.
* The harness reads registers of the coder by name (the pipeline valid bits, S0 step, the
  predictors, the sums, the packer, the length counter and the RTL's own model of A) and sizes B
  as the RTL does. A rename stops it at elaboration, and it cannot run with ``SYNTHESIS``
  defined.
* The stream checks follow one bit at a time from the code register to its output beat, and the
  code checks compare each code with the specification's code of the value that the harness
  computes. That a whole view decodes to its plain beats follows from the two together and is
  checked in simulation only.
* A compressed trailer waits for the coder to drain and for the field beat. Its wait is not
  bounded by a proof, and neither is a pixel's wait under TREADY stalls of any length.
* Reset is held only in the first cycle, so a reset in the middle of a view is not covered.

Harness assumptions
-------------------

Inputs are free in every cycle unless the list below constrains them. Each constraint is one that
the specification places on the environment or that the register file enforces.

* Reset is asserted in the first cycle and free afterwards in the ingress proof, and held only in
  the first cycle elsewhere.
* PIXELS_PER_VIEW and ROW_PIXELS lie between 1 and PIXELS_MAX, and DEGREE between 1 and
  MAX_DEGREE, because the registers refuse other values.
* The AXI slave of the loader proof returns ARLEN + 1 beats for each burst, in order, with RLAST
  on the last one. Its latency, RVALID gaps, data and responses are free.
* The loader proof takes the CRC result as a free value and the table contents as free data, so
  it proves control and accounting, not the CRC arithmetic.
* The ``view_seq`` prove task replaces the loader by its contract. Every rule of that contract
  is proved in the ``loader`` task, and the ``view_seq`` loader task runs the real loader.
* The staged parameters are free in every cycle. In the ``view_seq`` loader task the loader
  takes the staged DEGREE and MODES.PILEUP that the sequencer captures, as ``pmd_top`` wires
  them.
* The ``out_pack`` proof replaces the lanes by an environment that returns each issued result
  once, in any order. The ``credits`` and ``progress`` proofs run the real lanes, with
  coefficients, map entries and pixel data free.
* The front-end progress proofs hold reset only in the first cycle. The input holds a pixel
  and its tag until the handshake, and the output may be stalled for at most R = 3 cycles in a
  row. Table writes and pixel data are free.
* The neighbour proofs hold reset only in the first cycle and draw every view's ROW_PIXELS
  (1 to ROW_MAX), length, epoch, wide bit and flux with its first pixel. The index steps by one
  within a view, ROW_END follows from ROW_PIXELS and is set on the last pixel, and a view ends by
  PIXELS_MAX at the latest. A wide view's row ends are free. The charge-sharing mode of an epoch
  holds while a view of that epoch is open and while any of its pixels is inside, and is free
  otherwise, so it may change between any two views. Flags, starved bits, counts, the BAD select
  and table writes are free. The input holds a pixel until the handshake, and the output may be
  stalled for at most R = 3 or R = 7 cycles in a row. A pixel with charge sharing is due at the
  handshake of pixel p + ROW_PIXELS + 1 or of its view's last pixel, whichever comes first, and
  any other pixel at its own handshake. The release check counts the cycles with the output
  ready after that handshake and after the latest output handshake, as ``release_deadline``
  counts them. The ``output`` task leaves the output stalls free.
* The neighbour, binning, binning_queue and binning_pair harnesses take the stream rules above
  and below from one include, ``formal/neighbour/pmd_pixel_env.svh``.
* The ``binning`` and ``binning_queue`` proofs hold reset only in the first cycle and draw every
  view's ROW_PIXELS (1 to ROW_MAX), epoch and wide bit with its first pixel, and its length (1 to
  PIXELS_MAX) with its last. Row ends follow from ROW_PIXELS and are set on the view's last pixel, and a wide
  view's row ends are free. The BINNING bit of an epoch holds while a view of that epoch is open
  or waits at the input and while the harness's in-flight count of the epoch is not zero, and is
  free otherwise. Flags and bad bits are free, the other parameters and the data words are 0. In
  the ``order_free`` and ``members_free`` tasks every field that no stream rule sets and every
  parameter but the BINNING bit are free instead, but for the member count (1) and the binned
  bit (0). The input holds a pixel until the handshake, and the output may be stalled for at
  most R cycles in a row, in any pattern. R is 3, and the wait and latency tasks run again at
  R = 5 and R = 11. These are the longest stall runs that the log stage gives with charge
  sharing, where it takes a block every 3 x BINS cycles, at BINS 2 and at the default BINS 4.
  Longer runs come from backpressure behind the log stage.
* The ``binning_pair`` check drives the neighbour unit as the neighbour proofs do, with free
  parameters, selects, table writes, flags, starved bits and counts. The neighbour's output
  feeds the binning unit directly, and the binning unit's output may be stalled for at most
  R = 3 cycles in a row.
* The ``ingress_progress`` proof holds reset only in the first cycle. A beat is held with its
  TUSER and data until the handshake, as AXI4-Stream requires, and the rate corrector and the
  packer each stall a valid output for at most R = 3 cycles in a row. Admit, the header hold,
  the view sizes, the idle timeout and the data are free.
* The ``progress`` proof holds TREADY high and assumes that the record of a view is present once
  a later pixel has reached the distributor, because the next header has closed the view by
  then.

Limits
------

* Each proof covers the sizes in its row. The default build is proved only for the ingress.
* The two bounds of ``input_wait`` and ``progress`` add up to a bound from the distributor input
  to the output beat (172 cycles at the proof size and 648 at the default build), which the
  assertion ``pixel_progress_from_input`` of ``pmd_top`` checks in simulation. The bound is loose:
  the longest wait before issue that a cover run reached at the proof size is 19 cycles against
  the 126 proved. Credits, not only lanes, can hold a ready pixel even with TREADY high, when
  epochs of different degrees are in flight.
* With the charge-sharing mode changing at view boundaries, only the log stage's input wait is
  proved (``prove_change``). Its bound, 3R + 2 cycles, is 11 at R = 3 and 17 at R = 5, where it was
  proved once outside the test suite, and a bound one cycle lower fails at both. The latency and
  order properties with mode changes ran for 20 minutes each under pdr, alone, without an answer,
  so they are checked in simulation only (``neighbour.mode_change_between_views`` and the soak
  runs). The cover task runs with the mode off, where the bounds are reached. With the mode on they
  were not reached within the cover depth of 30, so the bounds are looser there.
* The neighbour bounds are loose. A cover run at R = 3, outside the test suite, reached an input
  wait of 24 cycles and a latency of 28 cycles after due, and neither 28 nor 32 cycles within
  43 steps of reset, against the 64 and 96 proved. The bounds were chosen from the unit's
  structure, not fitted to reached cases, and their formulas in ROW_MAX and R are proved at
  ROW_MAX 4 with R = 3 and R = 7 only.
* The release delay and gap of the neighbour unit (9 and 6 cycles with the output ready) are
  proved at ROW_MAX 4 with R = 3 only, and only in ``make formal-long``. CI checks them to 24
  cycles from reset, in which at most 23 pixels can enter, and its cover task reaches the delay
  at step 11 and the gap at step 15. The proof holds only while the ``reads``, ``order`` and
  ``progress`` tasks pass on the same text, because it assumes their checks. The harness stalls
  the output for at most 3 cycles in a row, so longer stalls are left to the simulation
  assertion ``release_deadline``, which checks the same rule in every run.
* The assertions ``input_wait_bounded_stalls`` and ``latency_after_due`` of pmd_neighbour check
  the same bounds in simulation with R taken as the longest output stall seen so far. A proof at
  one R covers that check only while the longest stall seen is R, so the check is proved for
  runs whose longest stall is 3 or 7 cycles, and is stricter than any proof for the others.
* ``rate_corr_change`` stays outside CI for its latency bound. Its input wait and order alone
  take 101 and 142 s under pdr, and together (239 s) they run in CI as ``prove_change`` of
  ``rate_corr_progress``. The latency property alone, with the tag of a waiting pixel left free
  (which only widens the environment), ran for 25 minutes on one core without an answer. The
  log stage's properties across a mode change showed the same pattern. No helper invariants for
  k-induction were written for either stage.
* The front-end bounds are proved at BINS 2 and R = 3 only. The formulas in R are fitted to the
  worst cases that cover runs reached at R = 3 and R = 5, and are not proved for other values.
  They do not hold at R = 0 for ``rate_corr_progress`` and ``log_norm_progress``, whose
  unstalled input wait is set by the schedule (PERIOD - 1 and BINS + 1 cycles).
* The bounds add up from the distributor back to the input stream. The input wait of a stage is
  the R of the stage upstream, and the latencies add, each from the handshake at a stage's input
  to the handshake at its output. With the distributor holding its input for at most 3 cycles,
  which no proof states, the chain gives:

  ================== ================ ===================== ========================
  stage              R (output stall) input wait            latency
  ================== ================ ===================== ========================
  bad-pixel replacer 3                3 (proved)            12 (proved)
  log stage          3                7 (proved)            15 (proved)
  neighbour unit     7                112 (proved)          160 after due (proved)
  rate corrector     112              113 (R + 1, open)     342 (3R + 6, open)
  ingress            113              113 for a pixel beat  1 + 113
  ================== ================ ===================== ========================

  A pixel beat therefore waits at most 113 cycles at ``s_axis`` and reaches the distributor
  input at most 114 + 342 + D + 160 + 15 + 12 = 643 + D cycles after its handshake, where D is
  the time from its handshake at the neighbour unit until it is due (0 without charge sharing,
  otherwise until pixel p + ROW_PIXELS + 1 or the view's last pixel arrives there). The sum is
  not closed: the rate corrector is proved at R = 3 only, and its two entries are its formulas
  evaluated at R = 112. Its bound under the neighbour unit's hold will be proved again after the
  rate corrector's change. The ingress entries follow from its proof at R = 3 only by the same
  formulas. A bad pixel inside a row adds its wait for the right neighbour. The log stage's
  latency holds for a fixed charge-sharing mode only, and across a mode change its input wait
  is 11 cycles, above the R = 7 at which the neighbour unit is proved.
* A header waits for the pads of a short view, and every pixel or pad handed on restarts the
  R + 2 cycle bound of ``ingress_progress``, so a header waits at most (n + 1) x (R + 2) + n
  cycles, where n is the number of pixels and pads handed on meanwhile. That bound assumes that
  the packer takes a record within R cycles. In the block it pops the record only when it loads
  the view's trailer, so a header that finds the four-entry record FIFO full waits for the
  output of the views before it, which no proof bounds.
* A bad pixel inside a row waits in the bad-pixel replacer for its right neighbour, which the
  input stream decides. Its bound starts at the handshake of that neighbour.
* The concurrent assertions ``input_wait_bounded`` and ``latency_bounded`` of pmd_rate_corr,
  pmd_log_norm and pmd_badpix (one shared checker, ``pmd_progress_check``) check the same rules
  in simulation against the longest output stall seen so far, with bounds written for every
  build. They are looser than the proved values at BINS 2 and were only checked by the test
  runs.
* The ``binning_queue`` proofs run at ROW_MAX 4 with PIXELS_MAX 8 and at ROW_MAX 8 with
  PIXELS_MAX 16, so they hold views of every length up to PIXELS_MAX at those sizes. In an
  earlier run of the same targets with yices in place of bitwuzla, ``order``, ``members``,
  ``flight``, ``latency``, ``order_row8``, ``members_row8`` and ``latency_row8`` took 8, 41, 438,
  13, 87, 164 and 111 s, so the engine matters more than the size.
* The ``binning_queue`` harness reads the registers of the unit, its skid and the flop model of
  its row RAM by name, and takes the member count of a row RAM word at a fixed bit offset of
  the unit's partial sums. A rename stops it at elaboration, a change of that layout makes it
  read the wrong bits, and a build with ``PMD_MACROS`` is not covered.
* The latency bound of ``binning_queue`` is one cycle above the worst case, ROW_MAX / 2 + 2 +
  (ROW_MAX / 2 + 4) x R cycles for R of 1 or more, because the simulation twin uses the same
  figure at R = 0, where the unit's schedule gives ROW_MAX / 2 + 3 (no proof runs at R = 0).
  Outside the suite, the same harness proves the worst case itself as the bound at ROW_MAX 4
  with R = 3, 5 and 11 and at ROW_MAX 8 with R = 5 and 11, in 7 to 23 s a task. On a copy of
  the harness without its leaving-time invariant, abc bmc3 finds a beat that leaves later than
  a bound one cycle lower at ROW_MAX 4 with R = 3 and 5 (steps 28 and 40) and at ROW_MAX 8
  with R = 5 (step 52), so the worst case is reached there. The cover task reaches a beat that
  leaves 16 cycles after it is due.
* The pair of the neighbour unit and the binning unit is proved by composition only, at ROW_MAX 4
  and PIXELS_MAX 256 with the binning unit's output stalled for at most 3 cycles in a row. Its
  in-flight count and latency are proved for the binning unit alone, at ROW_MAX 4 and 8 with
  PIXELS_MAX 8 and 16. Its check in one model (``binning_pair``, in ``make formal-long``) is
  bounded at a depth of 14 cycles from reset, which holds a few short views and the binned view of
  four blocks that its cover task reaches at step 13. A depth of 16 had not finished after 9
  minutes on bitwuzla (stuck at step 14) or 6 minutes on yices (at step 12), and abc bmc3 had
  reached step 12 after 206 s when it was stopped. That harness holds the modes of both epochs
  while any view is open or still has beats inside the pair, and lets at most seven views be inside
  at once, both narrower than the specification.
* The block flags (PADDED, REPLACED, SATURATED, STARVED and the bad bit), the good-member count
  and the sums of the binning unit are not part of the proofs.
* The input wait bound of ``binning`` is three cycles above the worst case, ROW_MAX / 2 - 1 +
  (ROW_MAX / 2 + 1) x R cycles for R of 2 or more. Outside the suite, pdr proves a wait of at
  most 10 and 16 cycles at ROW_MAX 4 with R = 3 and 5 and of at most 28 cycles at ROW_MAX 8
  with R = 5, and abc bmc3 finds a longer wait against each bound less one, at steps 16, 22
  and 34.
* Every ``binning`` and ``binning_queue`` property has its concurrent twin at the end of
  pmd_binning, so every simulation checks it: ``unbinned_tag_kept``, ``beat_index_of_view``,
  ``block_row_end``, ``beat_epoch_of_view``, ``beat_binned_of_view``, ``beat_not_early``,
  ``last_block_index``, ``block_members_exact``, ``block_members_entered``,
  ``flight_not_negative``, ``flight_at_view_end``, ``latency_after_due`` and
  ``input_wait_bounded``. The neighbour unit's properties have theirs there too:
  ``output_is_arrival`` (order and the wide bit), ``output_held``, ``output_single_pixel`` and
  ``release_deadline``. The members twin compares the number of pixels that each block
  absorbs, as the harness does, not which positions the unit summed. The latency and input
  wait twins use the figures of the proofs, with R taken as the longest output stall seen so
  far, and the proofs cover them only at ROW_MAX 4 and 8 with R = 3, 5 and 11.
* The ``binning_owed`` proof covers every binned view whose last pixel has entered and whose
  last beat has not left, which includes every view that owes blocks, at the unit's boundary
  only. That the view sequencer's count is the sum of the unit's and those of the stages around
  it is checked in simulation by the top level's assertions ``in_flight_split``,
  ``owed_blocks_in_flight`` and ``owed_views_held``. With the mechanism turned off in a copy
  of the unit (the owed flag never set), a bounded run of the property alone (abc bmc3,
  ROW_MAX 4) failed at step 6, so the property does not hold without it.
* The harnesses of ``loader``, ``credits``, ``progress`` and ``binning_owed`` read internal
  registers by name, so a rename stops them at elaboration. The ``binning_owed`` helpers also
  take the place of the entered field in a row RAM word from the order of the unit's partial
  sum fields.
* The refused list is proved for every error code. With the sequencer in the loop, the first
  list must load RATE, AIR, BAD and MAP before any check after INCOMPLETE can fail, which is
  far beyond the cover depth, so MODE_TABLE is reached only in the loader's own cover task,
  where CALIBRATED is free.
* The harness states the refused list over the whole list. The module checks it cycle by cycle
  (``a_list_keeps_records`` and ``a_start_captures`` of ``pmd_view_seq``), and the two together
  give the same rule.
* A START writes the staged parameters into the record of the epoch that is not active, also
  for a list that is refused later. No view samples that epoch before a commit, and the next
  list's START writes the record again, so the values of a refused list are never read.
* The ``table_copy`` proof reads the flop model of the RAM wrappers, so a build with
  ``PMD_MACROS`` is not covered. Its BINS 4 task runs outside CI, and BINS 6 is not proved: its
  model build alone ran for over 20 minutes, and the run was stopped.
* Table ownership is proved at the selects of the sequencer. That the rate corrector reads
  PILEUP with the select of the pixel's own epoch is checked in simulation only (the pile-up
  runs of ``dv/top/tests_pileup.mk``).
* Liveness is proved only as the bounds above. The rules of the ``ingress`` job are safety
  properties, and the ingress's progress is the ``ingress_progress`` job.
