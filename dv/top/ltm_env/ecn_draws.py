"""The ECN draw lanes of the interface document: one 16-bit LFSR per egress port."""
from .model import ECN_ONE

LFSR_TAPS = 0xB400
LFSR_PERIOD = 65535
# Steps between the lanes of two neighbouring ports
LANE_STEPS = 8192
# Offsets tried between a first beat's acceptance and the draw's step count
FIT_RANGE = range(-16, 17)


def lfsr_sequence():
    """The lane of port 0 from its reset value 0x0001, one entry per step."""
    values = []
    value = 1
    for _ in range(LFSR_PERIOD):
        values.append(value)
        value = (value >> 1) ^ (LFSR_TAPS if value & 1 else 0)
    return values


def fit_offsets(outcomes, sequence=None):
    """outcomes: (cycles from reset release to the first beat, port, probability, happened).
    Returns the offsets d for which the draw of port p's lane d steps after the beat's
    cycle explains every outcome (happened exactly when the draw is below P)."""
    sequence = sequence or lfsr_sequence()
    fits = []
    for offset in FIT_RANGE:
        if all((sequence[(cycle + offset + LANE_STEPS * port) % LFSR_PERIOD] < probability) == happened
               for cycle, port, probability, happened in outcomes if 1 < probability < ECN_ONE):
            fits.append(offset)
    return fits


# Offsets, in LFSR steps, tried in the two-lane build
TWO_LANE_FIT_RANGE = range(-40, 41)


def two_lane_index(cycle, offset, port, lane):
    """Step of port p's LFSR drawn by a lane in the two-lane build. Each LFSR steps twice
    per cycle, lane 0 takes the first value of the cycle and lane 1 the second."""
    return (2 * cycle + offset + lane + LANE_STEPS * port) % LFSR_PERIOD


def fit_two_lane_offsets(outcomes, sequence=None):
    """outcomes: (cycles from reset release to the first beat, port, lane, probability,
    happened). Returns the step offsets that explain every outcome."""
    sequence = sequence or lfsr_sequence()
    fits = []
    for offset in TWO_LANE_FIT_RANGE:
        if all((sequence[two_lane_index(cycle, offset, port, lane)] < probability) == happened
               for cycle, port, lane, probability, happened in outcomes if 1 < probability < ECN_ONE):
            fits.append(offset)
    return fits
