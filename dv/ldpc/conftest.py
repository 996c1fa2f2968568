import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

# The LDPC decoder's model package and test libraries import by their own names.
for folder in (HERE / "model", HERE / "top", HERE / "units"):
    sys.path.insert(0, str(folder))
