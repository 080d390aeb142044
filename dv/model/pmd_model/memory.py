class Memory:
    """Sparse byte-addressed image of the calibration memory."""

    def __init__(self):
        self.bytes = {}
        self.error_beats = set()  # 8-byte aligned addresses answered with SLVERR

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self.bytes[addr + offset] = value

    def read(self, addr, length):
        return bytes(self.bytes.get(addr + offset, 0) for offset in range(length))

    def resp_error(self, addr):
        return (addr & ~7) in self.error_beats

    def regions(self):
        """Contiguous (addr, bytes) runs, for loading a testbench RAM."""
        runs = []
        for addr in sorted(self.bytes):
            if runs and runs[-1][0] + len(runs[-1][1]) == addr:
                runs[-1][1].append(self.bytes[addr])
            else:
                runs.append((addr, bytearray([self.bytes[addr]])))
        return [(addr, bytes(data)) for addr, data in runs]
