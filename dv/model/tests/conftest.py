"""pytest setup for the model self-tests."""

import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[1]

# Put the model package and the FP64 reference on the path
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))
