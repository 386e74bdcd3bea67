import os
import sys

# One BLAS thread per test process. The coefficient design solves small systems many times, and
# threaded BLAS on a shared machine made it slower by a factor of thirty.
for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
