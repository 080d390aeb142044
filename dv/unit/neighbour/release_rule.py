from bisect import bisect_right

from pmd_model import arith

# Deadline of a pixel held for charge sharing, in cycles with the output ready: its delay after
# the release and its gap after the pixel before, as Run-time modes in the specification states
# for the neighbour unit. The binning unit's output register follows it in the pair under test and
# adds one cycle to the delay. It delays the pixel before by as much, so the gap stays.
NEIGHBOUR_DELAY = 9
BINNING_REGISTER = 1
RELEASE_DELAY = NEIGHBOUR_DELAY + BINNING_REGISTER
RELEASE_GAP = 6

# A pixel of a view with every mode off leaves the pair this many cycles after it enters the empty
# neighbour unit, with the output ready (Run-time modes).
PASS_DELAY = 3


def release_window(p, row_pixels, ppv):
    """(earliest, latest) of pixel p of a view with charge sharing in effect, as pixel indices.

    The pixel may leave once the last of its existing neighbours has arrived, and is released
    no later than the arrival of pixel min(p + ROW_PIXELS + 1, PPV - 1). The view's last pixel
    releases every pixel still held, which the PPV - 1 of the latest point states.
    """
    return arith.last_neighbour(p, row_pixels, ppv), min(p + row_pixels + 1, ppv - 1)


class ReleaseChecker:
    """Holds every output between the window bounds of its view.

    A pixel may leave only in a cycle after the arrival of its earliest point. The arrival of its
    latest point releases it, and from there it must leave within a delay, counted in cycles with
    the output ready, or within a gap after the pixel before it left if that is later. A held
    pixel has RELEASE_DELAY and RELEASE_GAP. A pixel of a view with charge sharing off has itself
    as both points, the pass delay and a gap of one cycle. The pass delay is the fixed delay of a
    pixel that passes an empty unit with the output ready, and with pass_delay None no deadline
    is checked. A missed deadline goes into misses, apart from the other errors. A due pixel must
    also have left before the input has been idle with the output ready for quiet_limit cycles
    in a row. Indices are global, counted over every pixel sent since reset.

    An output is keyed by its pixel index, or by any other key for a block, which has its bounds
    and the pixel at whose arrival it enters, and no deadline. A pixel that follows a binned view
    gives its gate, the key of that view's last block. The pair holds the next view's pixels while
    it forms and sends the blocks, so such a pixel is held to a deadline only when the arrival
    that releases it comes after its gate has left. A pixel that leaves right after a block has
    no gap bound for the same reason.
    """

    def __init__(self, quiet_limit, pass_delay=None):
        self.quiet_limit = quiet_limit
        self.pass_delay = pass_delay
        self.bounds = {}
        self.held = set()
        self.arrived = {}
        self.inside = []
        self.quiet = 0
        self.flagged = set()
        self.ready_cycles = []
        self.last_leave = None
        self.late = set()
        self.misses = []
        self.timed = 0
        self.entries = {}
        self.untimed = set()
        self.gates = {}
        self.left = {}

    def expect(self, key, earliest=None, latest=None, held=False, entry=None, timed=True,
               gate=None):
        self.bounds[key] = (key if earliest is None else earliest,
                            key if latest is None else latest)
        self.entries.setdefault(key if entry is None else entry, []).append(key)
        if held:
            self.held.add(key)
        if not timed:
            self.untimed.add(key)
        if gate is not None:
            self.gates[key] = gate

    def expect_view(self, base, row_pixels, ppv, correct, gate=None):
        for p in range(ppv):
            if correct:
                earliest, latest = release_window(p, row_pixels, ppv)
                self.expect(base + p, base + earliest, base + latest, held=True, gate=gate)
            else:
                self.expect(base + p, gate=gate)

    def arrive(self, index, cycle):
        self.arrived[index] = cycle
        self.inside += self.entries.pop(index, [])

    def gated(self, key):
        """Whether the key follows a binned view whose last block left after its release."""
        gate = self.gates.get(key)
        if gate is None:
            return False
        _, latest = self.bounds[key]
        release = self.arrived.get(latest)
        return gate not in self.left or (release is not None and release <= self.left[gate])

    def leave(self, key, cycle):
        """Errors of an output that leaves in this cycle."""
        name = key if isinstance(key, str) else f"pixel {key}"
        earliest, _ = self.bounds[key]
        if key in self.inside:
            self.inside.remove(key)
        if self.limits(key) is not None and not self.gated(key):
            self.timed += 1
        self.last_leave = None if key in self.untimed else cycle
        self.left[key] = cycle
        arrived = self.arrived.get(earliest)
        if arrived is None or arrived >= cycle:
            return [f"{name} left at cycle {cycle} before pixel {earliest} had arrived"]
        return []

    def ready_after(self, cycle, count):
        """The count-th cycle with the output ready after the given one, None if still to come."""
        position = bisect_right(self.ready_cycles, cycle) + count - 1
        return self.ready_cycles[position] if position < len(self.ready_cycles) else None

    def limits(self, key):
        """(delay, gap) of the output in ready cycles, None while the pass delay is unknown and
        for a block."""
        if self.pass_delay is None or key in self.untimed:
            return None
        if key in self.held:
            return RELEASE_DELAY, RELEASE_GAP
        return self.pass_delay, 1

    def deadline(self, key):
        """(cycle by which the output must have left, why), None while it cannot be told yet and
        for an output without a deadline."""
        _, latest = self.bounds[key]
        limits = self.limits(key)
        if limits is None or latest not in self.arrived or self.gated(key):
            return None
        delay, gap = limits
        release = self.arrived[latest]
        cycle = self.ready_after(release, delay)
        if cycle is None:
            return None
        why = f"pixel {latest} arrived at cycle {release}, {delay} ready cycles of delay"
        if self.last_leave is not None:
            behind = self.ready_after(self.last_leave, gap)
            if behind is None:
                return None
            if behind > cycle:
                cycle = behind
                why = f"the pixel before left at cycle {self.last_leave}, {gap} ready cycles of gap"
        return cycle, why

    def end_cycle(self, cycle, ready, offered):
        """Errors at the end of a cycle, in which a pixel was offered or not and the output was
        ready or not. A missed deadline goes into misses."""
        if ready:
            self.ready_cycles.append(cycle)

        # deadline of the oldest pixel inside
        if self.inside and self.inside[0] not in self.late:
            head = self.inside[0]
            due = self.deadline(head)
            if due is not None and cycle >= due[0]:
                self.late.add(head)
                self.misses.append(f"pixel {head} still held at cycle {cycle}, due by cycle {due[0]} "
                              f"({due[1]})")

        # quiet input
        self.quiet = self.quiet + 1 if ready and not offered else 0
        if self.quiet < self.quiet_limit:
            return []
        errors = []
        for key in self.inside:
            _, latest = self.bounds[key]
            if latest in self.arrived and key not in self.flagged:
                self.flagged.add(key)
                name = key if isinstance(key, str) else f"pixel {key}"
                errors.append(f"{name} still held at cycle {cycle}, {self.quiet} idle cycles "
                              f"after pixel {latest} arrived at cycle {self.arrived[latest]}")
        return errors

    def reset(self):
        self.bounds.clear()
        self.held.clear()
        self.arrived.clear()
        self.inside.clear()
        self.flagged.clear()
        self.ready_cycles.clear()
        self.late.clear()
        self.entries.clear()
        self.untimed.clear()
        self.gates.clear()
        self.left.clear()
        self.last_leave = None
        self.quiet = 0


# SCRIPTED UNITS
def scripted_arrivals(views, checker, gaps=None):
    """Expect the views and return the arrival cycle of every pixel, one a cycle but for the
    idle cycles that gaps maps a global index to."""
    base = 0
    for row_pixels, ppv, correct in views:
        checker.expect_view(base, row_pixels, ppv, correct)
        base += ppv
    arrivals = []
    cycle = 0
    for index in range(base):
        cycle += 1
        arrivals.append(cycle)
        cycle += (gaps or {}).get(index, 0)
    return arrivals


def replay(checker, arrivals, leaves, stalls=(), extra=0):
    """Run the checker over scripted arrival and leaving cycles and return its errors, missed
    deadlines included. stalls holds the cycles with the output not ready."""
    errors = []
    arrived_at = {cycle: index for index, cycle in enumerate(arrivals)}
    leaving_at = {cycle: index for index, cycle in enumerate(leaves)}
    for cycle in range(1, max(leaves) + extra + 2):
        if cycle in arrived_at:
            checker.arrive(arrived_at[cycle], cycle)
        if cycle in leaving_at:
            assert cycle not in stalls, f"scripted pixel {leaving_at[cycle]} leaves at a stall"
            errors += checker.leave(leaving_at[cycle], cycle)
        errors += checker.end_cycle(cycle, ready=cycle not in stalls, offered=cycle in arrived_at)
    return errors + checker.misses


def scripted_run(views, release, gaps=None, quiet_limit=20):
    """A scripted unit that takes one pixel a cycle and lets the pixels out in order, each at
    release(arrival of its earliest point, arrival of its latest point, own arrival) or the
    cycle after the pixel before it. gaps maps a global index to the idle cycles after its
    arrival. Returns the checker's errors, the arrival cycles and the leaving cycles."""
    checker = ReleaseChecker(quiet_limit)
    arrivals = scripted_arrivals(views, checker, gaps)
    leaves = []
    for index in range(len(arrivals)):
        earliest, latest = checker.bounds[index]
        wanted = release(arrivals[earliest], arrivals[latest], arrivals[index])
        leaves.append(max(leaves[-1] + 1 if leaves else 0, wanted))
    errors = replay(checker, arrivals, leaves, extra=quiet_limit)
    return errors, arrivals, leaves


def pipeline_run(views, pass_delay, stalls, gaps=None, late=(), quiet_limit=200):
    """A scripted unit whose stages all stop while the output is not ready. A pixel enters at
    the arrival of its latest point, moves through RELEASE_DELAY stages if held and pass_delay
    otherwise, and leaves in order once the pixel before it has been gone for RELEASE_GAP moving
    cycles if held and one otherwise. Each pixel in late stays one more cycle at the output.
    Returns the checker's errors, the arrival cycles and the leaving cycles."""
    checker = ReleaseChecker(quiet_limit, pass_delay)
    arrivals = scripted_arrivals(views, checker, gaps)
    count = len(arrivals)
    entry = [arrivals[checker.bounds[index][1]] for index in range(count)]
    held = [correct for _, ppv, correct in views for _ in range(ppv)]
    delay = [RELEASE_DELAY if h else pass_delay for h in held]
    gap = [RELEASE_GAP if h else 1 for h in held]
    leaves = []
    stage = {}
    since = None  # moving cycles since the last pixel left
    held_once = set()
    cycle = 0
    while len(leaves) < count:
        cycle += 1
        moving = cycle not in stalls
        for index in range(len(leaves), count):
            if entry[index] < cycle and index not in stage:
                stage[index] = 0
        if moving:
            for index in stage:
                stage[index] = min(stage[index] + 1, delay[index])
            if since is not None:
                since += 1
        head = len(leaves)
        if moving and stage.get(head) == delay[head] and (since is None or since >= gap[head]):
            if head in late and head not in held_once:
                held_once.add(head)
            else:
                leaves.append(cycle)
                del stage[head]
                since = 0
    errors = replay(checker, arrivals, leaves, stalls, extra=quiet_limit)
    return errors, arrivals, leaves
