import os
import tempfile

from lpw_case_io import CASES_DIR


def committed_cases_current(cases, prefix):
    with tempfile.TemporaryDirectory() as fresh:
        for name, seed, build, size in cases.CASES:
            case = cases.Case(prefix + name, seed, **size)
            build(case)
            case.finish(fresh)
            for kind in ("stim.txt", "expect.txt"):
                path = os.path.join(CASES_DIR, case.name, kind)
                assert os.path.exists(path), path
                with open(path) as old, open(os.path.join(fresh, case.name, kind)) as new:
                    assert old.read() == new.read(), path


def run_tests(namespace):
    tests = [(name, f) for name, f in sorted(namespace.items()) if name.startswith("test_")]
    failed = 0
    for name, function in tests:
        try:
            function()
            print("pass", name)
        except AssertionError as error:
            failed += 1
            print("FAIL", name, error)
    return 1 if failed else 0
