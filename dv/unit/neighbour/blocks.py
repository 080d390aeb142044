from pmd_model import arith

FLAG_STARVED = 0
FLAG_SATURATED = 1
FLAG_REPLACED = 2
FLAG_PADDED = 5
SUM_W = 22
DIFF_W = 25

# causes of a missing member, as the coverage names them
CAUSES = ("bad", "padded", "past the view", "past the row end", "below the last row")


def frame(row_pixels, ppv):
    """(W, H, BW, BH) of a binned view."""
    height = -(-ppv // row_pixels)
    return row_pixels, height, -(-row_pixels // 2), -(-height // 2)


def block_positions(k, row_pixels, ppv):
    """Frame positions of block k, the positions outside the frame left out, in index order."""
    width, height, block_width, _ = frame(row_pixels, ppv)
    row, column = divmod(k, block_width)
    return [(2 * row + i) * width + 2 * column + j for i in (0, 1) for j in (0, 1)
            if 2 * column + j < width and 2 * row + i < height]


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * b) for b, v in enumerate(values))


def absorbed(k, row_pixels, ppv):
    """Pixels of the view that block k takes out of the in-flight count. When the view's last
    block has no pixel of the view, it takes the last pixel from the block that holds it."""
    _, _, block_width, block_height = frame(row_pixels, ppv)
    last = block_width * block_height - 1
    count = sum(1 for p in block_positions(k, row_pixels, ppv) if p < ppv)
    if all(p >= ppv for p in block_positions(last, row_pixels, ppv)):
        row, column = divmod(ppv - 1, row_pixels)
        if k == row // 2 * block_width + column // 2:
            count -= 1
        if k == last:
            count += 1
    return count


def block(k, row_pixels, pixels, bad, diffs, bins):
    """Output fields of block k of a binned view, tag.seq, epoch and flux aside, with the merge
    delta, the coverage causes and the first, last and latest members as pixel indices.

    pixels[p] holds padded, flags, starved and count of pixel p, bad[p] its BAD bit and diffs[p]
    its (De, Dc), which are 0 without charge sharing."""
    ppv = len(pixels)
    width, height, block_width, block_height = frame(row_pixels, ppv)
    row, column = divmod(k, block_width)
    positions = block_positions(k, row_pixels, ppv)
    inside = [p for p in positions if p < ppv]
    good = [p for p in inside if not pixels[p]["padded"] and not bad[p]]
    n = len(good)

    # sums of the good members
    count = [sum(pixels[p]["count"][b] for p in good) for b in range(bins)]
    edge = [sum(diffs[p][0][b] for p in good) for b in range(bins)]
    corner = [sum(diffs[p][1][b] for p in good) for b in range(bins)]
    starved = 0
    if good:
        for b in range(bins):
            if all(pixels[p]["starved"] >> b & 1 for p in good):
                starved |= 1 << b

    # flags
    all_padded = all(p >= ppv or pixels[p]["padded"] for p in positions)
    if n == 0 and all_padded:
        flags = 1 << FLAG_PADDED
    else:
        flags = 0
        if any(pixels[p]["flags"] >> FLAG_SATURATED & 1 for p in good):
            flags |= 1 << FLAG_SATURATED
        if 1 <= n <= 3:
            flags |= 1 << FLAG_REPLACED
        if starved:
            flags |= 1 << FLAG_STARVED

    causes = set()
    if any(bad[p] and not pixels[p]["padded"] for p in inside):
        causes.add("bad")
    if any(pixels[p]["padded"] for p in inside):
        causes.add("padded")
    if len(inside) < len(positions):
        causes.add("past the view")
    if width % 2 and column == block_width - 1:
        causes.add("past the row end")
    if height % 2 and row == block_height - 1:
        causes.add("below the last row")

    out = {
        "index": k,
        "row_end": int(column == block_width - 1),
        "view_first": int(k == 0),
        "view_last": int(k == block_width * block_height - 1),
        "wide": 0,
        "bad": int(n == 0 and not all_padded),
        "flags": flags,
        "members": n,
        "starved": starved,
        "count": pack(count, SUM_W),
        "edge_diff": pack(edge, DIFF_W),
        "corner_diff": pack(corner, DIFF_W),
        "row_pixels": 0,
        "binned": 1,
    }
    return {"out": out, "delta": 1 - absorbed(k, row_pixels, ppv), "causes": causes, "n": n,
            "first": inside[0] if inside else ppv - 1, "last": inside[-1] if inside else ppv - 1,
            "inside": inside, "past": len(inside) < len(positions)}


def view_blocks(row_pixels, pixels, bad, diffs, bins):
    """Every block of a binned view in output order."""
    _, _, block_width, block_height = frame(row_pixels, len(pixels))
    return [block(k, row_pixels, pixels, bad, diffs, bins)
            for k in range(block_width * block_height)]


def block_window(entry, row_pixels, ppv, correct):
    """(earliest, latest) pixel of a block: its members that are pixels of the view must have
    arrived, with their own windows when charge sharing holds them, and the last of their release
    points lets the block out. A block with a member past the view is known to be complete only
    at the view's last pixel."""
    if entry["past"]:
        return ppv - 1, ppv - 1
    if not correct:
        return entry["last"], entry["last"]
    earliest = max(arith.last_neighbour(p, row_pixels, ppv) for p in entry["inside"])
    latest = max(min(p + row_pixels + 1, ppv - 1) for p in entry["inside"])
    return earliest, latest


def unpack(word, width, count):
    mask = (1 << width) - 1
    return [(word >> (width * b)) & mask for b in range(count)]
