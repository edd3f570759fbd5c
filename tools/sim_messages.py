"""The simulator's run-time messages that the scripts of dv/ read."""

import re

# A $error or a failed assertion of a testbench or bound checker, with its source line
CHECK_FAILED = re.compile(r"^ERROR: \S+:\d+: ")
