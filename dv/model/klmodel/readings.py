"""Readings of points that the interface specification leaves open.

Every module of the model takes these choices from here, so a different
answer from the specification changes one line.
"""

# Shortened symbols take part in the check-node pass, the syndrome and the
# HARQ output with their table decisions, not forced to zero.
SHORTENED_DECISION_FROM_TABLES = True

# With a CRC profile every written result (OK, NOT_CONVERGED, CRC_FAIL) is
# checked. NOT_CONVERGED wins over CRC_FAIL, and the record carries CRC,
# CRC_CHECKED and CRC_OK for it too.
CRC_CHECKED_ON_NOT_CONVERGED = True

# A completed load gives the slot a generation different from the one it had.
# Only the change is checked, not the increment.
GENERATION_CHANGES_ON_LOAD = True
