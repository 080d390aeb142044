from dataclasses import dataclass
from math import comb


@dataclass(frozen=True)
class Config:
    """Build configuration, mirroring pmd_cfg_t (defaults are the default build)."""

    BINS: int = 4
    MATERIALS: int = 3
    MAX_DEGREE: int = 3
    LANES: int = 8
    PIXELS_MAX: int = 4096
    GROUPS: int = 64
    ROW_MAX: int = 64

    @property
    def slot_groups(self):
        """G = max(MATERIALS, 3), the slots taken by one monomial."""
        return max(self.MATERIALS, 3)

    def terms(self, degree):
        return comb(self.BINS + degree, degree)

    def slots(self, degree):
        return self.slot_groups * self.terms(degree)

    def rounds(self, degree):
        return -(-self.slots(degree) // self.LANES)

    @property
    def rows(self):
        return self.rounds(self.MAX_DEGREE)

    @property
    def group_width(self):
        return max(1, (self.GROUPS - 1).bit_length())

    @property
    def seq_modulus(self):
        return 2 * self.LANES

    @property
    def out_width(self):
        return max(16 * self.MATERIALS + 8, 56)

    @property
    def air_words(self):
        """64-bit words in one AIR image entry, ceil(BINS/4)."""
        return -(-self.BINS // 4)

    @property
    def two_beat_header(self):
        return self.BINS < 4

    def image_bytes(self, table, degree=None, count=1):
        """Exact byte size of a table image (table: 0 RATE .. 4 COEF, 5 PILEUP)."""
        if table == 0:
            return 512
        if table == 1:
            return self.PIXELS_MAX * 8 * self.air_words
        if table == 2:
            return self.PIXELS_MAX // 8
        if table == 3:
            return self.PIXELS_MAX
        if table == 5:
            return 256 * (self.BINS - 1)
        return count * self.rounds(degree) * self.LANES * 4
