"""Signal reads shared by the cocotb testbenches."""


def read_bits(handle):
    """Integer value of a handle with its bits as text (MSB first); the value is None when a bit is X or Z."""
    # The text comes straight from the simulator, because building a LogicArray for every read of every cycle was a
    # large part of the testbenches' time
    text = handle._handle.get_signal_val_binstr()
    try:
        return int(text, 2), text
    except ValueError:
        return None, text
