# Test import paths: the models under dv/ and the helpers in dv/tests
import sys
from pathlib import Path

for folder in (Path(__file__).parent, Path(__file__).parent / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))
