from model.fixed import trunc

BLOCK = 16


class Ingest:
    """One channel's LOS by power, on the samples stored in its FIFO."""

    def __init__(self, los_power):
        self.los_power = los_power
        self.los = False
        self.block_sum = 0
        self.block_count = 0
        self.gap_next = False

    def take(self, x_i, x_q, dropped=False):
        """Word stored for a sample, or None when it is dropped at a full FIFO."""
        word = None
        if dropped:
            self.gap_next = True
        else:
            word = {"i": x_i, "q": x_q, "los": self.los, "gap": self.gap_next}
            self.gap_next = False
        self.block_sum += x_i * x_i + x_q * x_q
        self.block_count += 1
        if self.block_count == BLOCK:
            self.los = trunc(trunc(self.block_sum, 4), 8) < self.los_power
            self.block_sum = 0
            self.block_count = 0
        return word
