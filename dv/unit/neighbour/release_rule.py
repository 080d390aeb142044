from pmd_model import arith


def release_window(p, row_pixels, ppv):
    """(earliest, latest) of pixel p of a view with charge sharing in effect, as pixel indices.

    The pixel may leave once the last of its existing neighbours has arrived, and is released
    no later than the arrival of pixel min(p + ROW_PIXELS + 1, PPV - 1). The view's last pixel
    releases every pixel still held, which the PPV - 1 of the latest point states.
    """
    return arith.last_neighbour(p, row_pixels, ppv), min(p + row_pixels + 1, ppv - 1)


class ReleaseChecker:
    """Holds every pixel between the window bounds of its view.

    A pixel may leave only in a cycle after the arrival of its earliest point. Once its latest
    point has arrived it is due, and it must have left before the input has been idle with the
    output ready for quiet_limit cycles in a row. A pixel of a view with charge sharing off has
    itself as both points. Indices are global, counted over every pixel sent since reset.
    """

    def __init__(self, quiet_limit):
        self.quiet_limit = quiet_limit
        self.bounds = {}
        self.arrived = {}
        self.inside = []
        self.quiet = 0
        self.flagged = set()

    def expect(self, index, earliest=None, latest=None):
        self.bounds[index] = (index if earliest is None else earliest,
                              index if latest is None else latest)

    def expect_view(self, base, row_pixels, ppv, correct):
        for p in range(ppv):
            if correct:
                earliest, latest = release_window(p, row_pixels, ppv)
                self.expect(base + p, base + earliest, base + latest)
            else:
                self.expect(base + p)

    def arrive(self, index, cycle):
        self.arrived[index] = cycle
        self.inside.append(index)

    def leave(self, index, cycle):
        """Errors of a pixel that leaves in this cycle."""
        earliest, _ = self.bounds[index]
        if index in self.inside:
            self.inside.remove(index)
        arrived = self.arrived.get(earliest)
        if arrived is None or arrived >= cycle:
            return [f"pixel {index} left at cycle {cycle} before pixel {earliest} had arrived"]
        return []

    def end_cycle(self, cycle, idle):
        """Errors at the end of a cycle. idle: no pixel offered and the output ready."""
        self.quiet = self.quiet + 1 if idle else 0
        if self.quiet < self.quiet_limit:
            return []
        errors = []
        for index in self.inside:
            _, latest = self.bounds[index]
            if latest in self.arrived and index not in self.flagged:
                self.flagged.add(index)
                errors.append(f"pixel {index} still held at cycle {cycle}, {self.quiet} idle cycles "
                              f"after pixel {latest} arrived at cycle {self.arrived[latest]}")
        return errors

    def reset(self):
        self.bounds.clear()
        self.arrived.clear()
        self.inside.clear()
        self.flagged.clear()
        self.quiet = 0


# SCRIPTED UNITS
def scripted_run(views, release, gaps=None, quiet_limit=20):
    """A scripted unit that takes one pixel a cycle and lets the pixels out in order, each at
    release(arrival of its earliest point, arrival of its latest point, own arrival) or the
    cycle after the pixel before it. gaps maps a global index to the idle cycles after its
    arrival. Returns the checker's errors, the arrival cycles and the leaving cycles."""
    checker = ReleaseChecker(quiet_limit)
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
    leaves = []
    for index in range(base):
        earliest, latest = checker.bounds[index]
        wanted = release(arrivals[earliest], arrivals[latest], arrivals[index])
        leaves.append(max(leaves[-1] + 1 if leaves else 0, wanted))

    errors = []
    arrived_at = {cycle: index for index, cycle in enumerate(arrivals)}
    leaving_at = {cycle: index for index, cycle in enumerate(leaves)}
    for cycle in range(1, leaves[-1] + quiet_limit + 2):
        if cycle in arrived_at:
            checker.arrive(arrived_at[cycle], cycle)
        if cycle in leaving_at:
            errors += checker.leave(leaving_at[cycle], cycle)
        errors += checker.end_cycle(cycle, idle=cycle not in arrived_at)
    return errors, arrivals, leaves
