"""Model test setup"""

import sys
from pathlib import Path

MODEL_DIR = Path(__file__).resolve().parent.parent
REPO_ROOT = MODEL_DIR.parent.parent

# Make rk_model importable without installing it
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))
