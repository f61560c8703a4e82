import functools
import sys
import traceback
from pathlib import Path

import wtn_diag_model
import wtn_sim4


def share_simulators():
    """Builds each netlist simulator once per process, for every case the process makes."""
    wtn_sim4.fast_cut = functools.lru_cache(maxsize=None)(wtn_sim4.fast_cut)
    wtn_sim4.fast_scan = functools.lru_cache(maxsize=None)(wtn_sim4.fast_scan)
    wtn_diag_model.defect_cells = functools.lru_cache(maxsize=None)(wtn_diag_model.defect_cells)


def run_case(generate_one, path, outdir, marker):
    """One case of a batch. Any error is reported and removes the case's marker file, so that the
    case counts as not generated and the next one still runs."""
    try:
        done = generate_one(path, outdir)
    except Exception:
        print(f'{Path(sys.argv[0]).name}: {path}:', file=sys.stderr)
        traceback.print_exc()
        done = False
    if not done:
        (Path(outdir) / marker).unlink(missing_ok=True)
    return done
