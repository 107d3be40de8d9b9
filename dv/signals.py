"""Signal reads shared by the cocotb testbenches."""


def read_text(handle):
    """Value of a handle as the simulator's binary string, MSB first, with any X or Z as a letter."""
    # The text comes straight from the simulator, because building a LogicArray for every read of every cycle was a
    # large part of the testbenches' time. This is the only place that reaches into cocotb's private _handle.
    return handle._handle.get_signal_val_binstr()


def read_bits(handle):
    """Integer value of a handle with its bits as text (MSB first); the value is None when a bit is X or Z."""
    text = read_text(handle)
    try:
        return int(text, 2), text
    except ValueError:
        return None, text


def read_named(dut, handles, name):
    """read_bits of a signal of the top level by name, with its handle kept in handles after the first read."""
    handle = handles.get(name)
    if handle is None:
        handle = handles[name] = getattr(dut, name)
    return read_bits(handle)
