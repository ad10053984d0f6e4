"""Cost lines (K) of the log that gsn_cost_harness writes, for the cost and census checks."""

from collections import namedtuple

CostLine = namedtuple(
    "CostLine", "frame row col slot_b first last last_row clamp luma8 edge costs invalid"
)


def parse_cost_line(fields):
    """The fields of one K line, or None where the line is not in the harness's form."""
    if len(fields) != 13 or fields[0] != "K":
        return None
    try:
        numbers = [int(value) for value in fields[1:11]]
        costs = int(fields[11], 16)
        invalid = int(fields[12], 16)
    except ValueError:
        return None
    return CostLine(*numbers, costs, invalid)
