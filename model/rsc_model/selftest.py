# Model self-checks

import importlib.util
import os
import sys
import time

TESTS = ["test_crc", "test_trellis", "test_siso", "test_map", "test_decode", "test_inner", "test_vectors"]


def main():
    folder = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests")
    sys.path.insert(0, folder)
    failed = []
    for name in TESTS:
        path = os.path.join(folder, name + ".py")
        print("running %s" % name, flush=True)
        start = time.time()
        try:
            spec = importlib.util.spec_from_file_location(name, path)
            module = importlib.util.module_from_spec(spec)
            spec.loader.exec_module(module)
            failures = module.main()
        except Exception as error:  # a crash counts as a failure
            print("FAIL %s raised %r" % (name, error))
            failures = 1
        print("%s finished in %.1f s" % (name, time.time() - start), flush=True)
        if failures:
            failed.append(name)
    if failed:
        print("FAIL model self-checks: %s" % ", ".join(failed))
        return 1
    print("PASS model self-checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
