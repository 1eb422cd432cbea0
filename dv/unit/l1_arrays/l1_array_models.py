"""Reference models for the L1 tag, data and state arrays."""

SETS = 64
WAYS = 8
BANKS = 8
TAG_BITS = 44
WORD_BITS = 64
LINE_BITS = WAYS * WORD_BITS
ROW_TAG_BITS = WAYS * TAG_BITS
MESI_INVALID = 0


class MaskedRows:
    """Rows of a RAM whose bits are known only once written."""

    def __init__(self, rows, width):
        self.full = (1 << width) - 1
        self.data = [0] * rows
        self.known = [0] * rows

    def write(self, row, mask, data):
        self.data[row] = (self.data[row] & (self.full & ~mask)) | (data & mask)
        self.known[row] |= mask

    def read(self, row):
        return self.data[row], self.known[row]


class PlruTree:
    """Tree PLRU over 8 ways, node n has children 2n+1 (lower ways) and 2n+2."""

    def __init__(self):
        self.nodes = [0] * (WAYS - 1)

    def touch(self, way):
        node = 0
        for level in range(3):
            side = (way >> (2 - level)) & 1
            self.nodes[node] = 1 - side
            node = 2 * node + 1 + side

    def victim(self):
        node = 0
        way = 0
        for _ in range(3):
            side = self.nodes[node]
            way = way * 2 + side
            node = 2 * node + 1 + side
        return way

    def bits(self):
        return sum(bit << index for index, bit in enumerate(self.nodes))


class StateModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.mesi = [[MESI_INVALID] * WAYS for _ in range(SETS)]
        self.plru = [PlruTree() for _ in range(SETS)]

    def mesi_row(self, set_index):
        return sum(state << (2 * way) for way, state in enumerate(self.mesi[set_index]))
