# ============================================================================
# timebase.py
# Bounds on the time base seen from the testbench
# ============================================================================

from .formats import MASK32


class TimeBase:
    """Brackets now at any cycle after a calibration.

    now(c) = value + floor((c - t) / prescale) for c >= t, where the tick
    that made now equal to value fell at a cycle t in [t_lo, t_hi]. Reads of
    NOW narrow [t_lo, t_hi], because each read samples now somewhere between
    its address handshake and its data.
    """

    def __init__(self, prescale=1):
        self.prescale = prescale
        self.value = 0
        self.t_lo = 0
        self.t_hi = 0
        self.known = False

    def restart(self, prescale, cycle_lo, cycle_hi, value=None):
        """Time is unknown from here until calibrated."""
        self.prescale = prescale
        self.known = False
        if value is not None:
            self.value = value
        self.t_lo = cycle_lo
        self.t_hi = cycle_hi

    def calibrate(self, reads):
        """reads: (ar_cycle, r_cycle, value) of successive NOW reads."""
        base_ar, base_r, base_value = reads[-1]
        if self.prescale == 0:
            self.value, self.t_lo, self.t_hi = base_value, base_ar, base_ar
            self.known = True
            return 0
        period = self.prescale
        lo = base_ar - period + 1
        hi = base_r
        for ar, r, value in reads:
            steps = ((value - base_value) & MASK32)
            if steps & 0x80000000:
                steps -= 1 << 32
            lo = max(lo, ar - period + 1 - steps * period)
            hi = min(hi, r - steps * period)
        if lo > hi:
            raise ValueError(f"NOW reads disagree with prescale {period}: {reads}")
        self.value, self.t_lo, self.t_hi = base_value, lo, hi
        self.known = True
        return hi - lo

    def now_range(self, cycle):
        if self.prescale == 0:
            return self.value, self.value
        lo = self.value + (cycle - self.t_hi) // self.prescale
        hi = self.value + (cycle - self.t_lo) // self.prescale
        return lo & MASK32, hi & MASK32

    def cycle_reaching(self, deadline):
        """Latest cycle at which now can first equal or pass the deadline."""
        if self.prescale == 0:
            return None
        ahead = (deadline - self.value) & MASK32
        if ahead & 0x80000000:
            return self.t_hi
        return self.t_hi + ahead * self.prescale
