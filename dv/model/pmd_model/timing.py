"""Edges of LOAD_STATUS.BUSY, PENDING and HOLDING and of STATUS.HOLD, from the ports."""

from collections import deque
from dataclasses import dataclass

END_DELAY = 8  # most edges from a list's last read beat, or from its capture, to its end
NEVER = float("inf")


@dataclass
class ReadPass:
    """One pass of the loader over a list, and the read beats that it has received."""

    required: int = None  # beats that its outcome needs, None until the pass is judged
    beats: int = 0
    issued: int = 0  # beats of the bursts given to it
    bursts: int = 0  # its bursts still waiting for RLAST
    last: int = None  # edge of its latest beat
    first_burst: int = None  # edge of its first AR handshake

    @property
    def complete(self):
        return self.required is not None and self.beats >= self.required and not self.bursts

    def window(self):
        """(earliest, latest) end edge from the beats. The pass ends after its beats, drained
        ones included, so it cannot end before its last beat while one is due."""
        if not self.required:
            return None
        if not self.complete:
            return NEVER, None
        return self.last, self.last + END_DELAY


@dataclass
class LoadRun:
    """One list, from the START write that requested it to its end and commit."""

    start: int  # edge at which the START write took effect
    capture: dict = None  # the model's capture record, None while the request is held
    quiesced: bool = False
    verify: ReadPass = None
    main: ReadPass = None  # the pass of a normal list, or the write pass
    ok: bool = None  # the list commits; None for a quiesced list whose write pass is not judged
    end: int = None  # edge of LOAD_DONE or LOAD_ERROR, once known exactly
    committed: int = None  # edge of its commit

    @property
    def passes(self):
        if self.capture is None:
            return []
        if self.verify is None:
            return [self.main]
        return [self.verify, self.main] if self.main is not None else [self.verify]

    @property
    def final(self):
        return self.passes[-1]


class LoaderTiming:
    """Predicts the loader's status bits at a read from the edges the model knows.

    The model reports the edge of each START write, each capture and commit, and every AR and R
    handshake of m_axi. A bit is predicted as 0 or 1 where those edges fix it, and as None
    inside the windows that the specification leaves open. A list ends once it has every beat
    that its outcome needs and no burst is due, at its last beat or up to END_DELAY edges later
    (after its capture for a list that reads nothing). A verify pass ends between its last beat
    and the first read of the write pass. A quiesced commit takes effect one edge after
    LOAD_DONE, so ``commit_seen`` fixes the end of a quiesced list once the testbench has seen
    COMMIT_DONE.

    ``judge_write`` is called with no argument to judge a write pass before the model runs it,
    and returns its ListResult.
    """

    def __init__(self, judge_write):
        self.judge_write = judge_write
        self.runs = deque()
        self.bursts = deque()  # [pass, beats left] of every burst waiting for RLAST, in order
        self.commit_edges = []  # commit edges seen at irq_o, ahead of the event order

    # EVENTS
    def request(self, edge):
        """A START write took effect with no request held."""
        self.runs.append(LoadRun(start=edge))

    def capture(self, record, quiesced, result):
        """The model captured the held request (``record`` is its entry in ``Model.captures``).
        ``result`` is the list's outcome, or that of its verify pass when quiesced."""
        run = next((run for run in self.runs if run.capture is None), None)
        if run is None:
            run = LoadRun(start=record["edge"])
            self.runs.append(run)
        run.capture = record
        run.quiesced = quiesced
        first = ReadPass(required=result.beats)
        if not quiesced:
            run.main, run.ok = first, result.ok
        elif result.ok:
            run.verify, run.main = first, ReadPass()
        else:
            run.verify, run.ok = first, False

    def write_judged(self, result):
        """The model ran the write pass of the quiesced list in its hold."""
        run = self._quiesced()
        if run is not None:
            run.main.required = result.beats
            run.ok = result.ok

    def committed(self, edge):
        run = next((run for run in self.runs
                    if run.capture is not None and run.ok is not False and run.committed is None),
                   None)
        if run is None:
            return
        run.committed = edge
        run.ok = True
        if run.quiesced and run.end is None:
            run.end = edge - 1

    def commit_seen(self, edge):
        self.commit_edges.append(edge)

    def burst(self, edge, beats):
        """An AR handshake for ``beats`` beats."""
        read_pass = self._reader()
        if read_pass is None:
            return
        read_pass.issued += beats
        read_pass.bursts += 1
        if read_pass.first_burst is None:
            read_pass.first_burst = edge
        self.bursts.append([read_pass, beats])

    def beat(self, edge, last):
        """An R handshake, RLAST being ``last``."""
        if not self.bursts:
            return
        burst = self.bursts[0]
        read_pass = burst[0]
        read_pass.beats += 1
        read_pass.last = edge
        burst[1] -= 1
        if last or not burst[1]:
            self.bursts.popleft()
            read_pass.bursts -= 1

    def _reader(self):
        """The pass that an AR handshake belongs to: the first that still needs beats, or the
        latest one that has read when every pass has its beats (a drain after an error)."""
        for run in self.runs:
            for read_pass in run.passes:
                if read_pass.required is None:
                    self._judge(run)
                if read_pass.issued < read_pass.required:
                    return read_pass
        for run in reversed(self.runs):
            for read_pass in reversed(run.passes):
                if read_pass.first_burst is not None:
                    return read_pass
        return None

    def _judge(self, run):
        result = self.judge_write()
        run.main.required = result.beats
        run.ok = result.ok

    def _quiesced(self):
        return next((run for run in reversed(self.runs) if run.quiesced and run.main is not None),
                    None)

    # WINDOWS
    def _end(self, run, previous):
        """(earliest, latest) edge of the list's end; latest is None while unbounded."""
        if run.end is not None:
            return run.end, run.end
        if run.quiesced and run.ok is not False and run.main is not None:
            commit = next((edge for edge in self.commit_edges
                           if edge > run.capture["edge"]), None)
            if commit is not None:
                return commit - 1, commit - 1
        earliest = run.start + 2
        if previous is not None:
            earliest = max(earliest, previous[0])
        final = run.final
        if final is run.main and run.verify is not None and final.required is None:
            # the write pass has not read yet
            return NEVER if run.verify.required else earliest, None
        window = final.window()
        if window is not None:
            latest = window[1]
            if run.committed is not None:
                latest = run.committed if latest is None else min(latest, run.committed)
            return max(earliest, window[0]), latest
        if final is run.main and run.verify is not None:
            # a quiesced list that reads nothing waits for the drain, which has no bound here
            return earliest, None
        late = _capture_late(run.capture)
        if late is not None and previous is not None:
            late = None if previous[1] is None else max(late, previous[1] + 1)
        return earliest, None if late is None else late + END_DELAY

    def _windows(self):
        windows = []
        previous = None
        for run in self.runs:
            if run.capture is None:
                windows.append((run, None))
                continue
            previous = self._end(run, previous)
            windows.append((run, previous))
        return windows

    def _retire(self, seen):
        while self.runs and self.runs[0].capture is not None:
            run = self.runs[0]
            if run.ok is not False and (run.committed is None or run.committed > seen):
                break
            _, latest = self._end(run, None)
            if latest is None or latest > seen or any(p.bursts for p in run.passes):
                break
            self.runs.popleft()
        floor = seen
        if self.runs and self.runs[0].capture is not None:
            floor = min(floor, self.runs[0].capture["edge"])
        self.commit_edges = [edge for edge in self.commit_edges if edge > floor]

    # BITS
    def bits(self, seen):
        """(BUSY, PENDING, HOLD) after edge ``seen``, each 0, 1 or None."""
        self._retire(seen)
        busy, pending, hold = [], [], []
        for run, window in self._windows():
            if seen < run.start + 1:
                continue
            if window is None:
                busy.append(1)
                continue
            earliest, latest = window
            ended = 0 if latest is not None and seen >= latest else None
            busy.append(1 if seen < earliest else ended)
            pending.append(self._pending(run, seen, earliest, latest))
            hold.append(self._hold(run, seen, earliest, latest))
        return _any(busy), _any(pending), _any(hold)

    def _pending(self, run, seen, earliest, latest):
        if run.ok is False or seen < earliest:
            return 0
        if run.committed is not None and seen >= run.committed:
            return 0
        if run.quiesced:
            # LOAD_DONE and the release of the hold come one edge before the commit
            if earliest == latest:
                return int(seen == earliest)
            return 0 if latest is not None and seen > latest else None
        return 1 if latest is not None and seen >= latest else None

    def _hold(self, run, seen, earliest, latest):
        if not run.quiesced or run.verify is None or run.main is None:
            return 0
        verify = run.verify
        rise = verify.window()[0] if verify.required else run.start + 1
        if seen < rise or latest is not None and seen >= latest:
            return 0
        # the hold is set before the write pass issues its first read
        held = run.main.first_burst
        if held is not None and held <= seen < earliest:
            return 1
        return None


def _capture_late(record):
    """Latest edge at which the block can have captured the list of a capture record."""
    closed = record["closed"]
    return None if closed is None else closed + 1


def _any(states):
    if 1 in states:
        return 1
    if None in states:
        return None
    return 0
