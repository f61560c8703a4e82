import os
import time
import traceback


def cpu_seconds():
    used = os.times()
    return used.user + used.system + used.children_user + used.children_system


def run(checks, notes, selected=(), cpu=False):
    """Runs the checks, or those named in selected, and returns the exit status."""
    clock, unit = (cpu_seconds, 's of cpu') if cpu else (time.time, 's')
    passed = 0
    failed = 0
    for function in checks:
        if selected and function.__name__ not in selected:
            continue
        start = clock()
        try:
            function()
        except Exception:
            failed += 1
            print(f'FAIL {function.__name__}')
            traceback.print_exc()
        else:
            passed += 1
            print(f'PASS {function.__name__} ({clock() - start:.1f} {unit})')
    for note in notes:
        print(f'note: {note}')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed or not passed else 0
