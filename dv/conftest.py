import sys
from pathlib import Path

MODEL = str(Path(__file__).resolve().parent / "model")
if MODEL not in sys.path:
    sys.path.insert(0, MODEL)
