"""Signal access: inputs written only on change, outputs read as integers."""


class SignalError(AssertionError):
    pass


class Drive:
    """An input of the block; the last written value is cached."""

    def __init__(self, handle, value=0):
        self.handle = handle
        self.value = None
        self.set(value)

    def set(self, value):
        if value != self.value:
            self.handle.value = value
            self.value = value


def read(handle, what=None):
    """Integer value of an output; an unknown bit is an error."""
    value = handle.value
    if not value.is_resolvable:
        raise SignalError(f"{what or handle._name} is unknown: {value}")
    return int(value)


def read_lane(handle, lane, width, what=None):
    """One element of a packed per-lane or per-half output; only its own bits must be known."""
    value = handle.value
    if value.is_resolvable:
        return (int(value) >> (lane * width)) & ((1 << width) - 1)
    bits = str(value)
    total = len(bits)
    element = bits[total - (lane + 1) * width:total - lane * width]
    if any(bit not in "01" for bit in element):
        raise SignalError(f"{what or handle._name}[{lane}] is unknown: {element}")
    return int(element, 2)
