# ============================================================================
# checklib.py : pass and fail counting shared by the checkers
# ============================================================================

import argparse
import sys
import traceback

from runlog import Run, RunError

MESSAGE_LIMIT = 30


class Tally:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0
        self.printed = 0

    def note(self, message):
        print(f"{self.name}: {message}")

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.fail(message)
        return condition

    def fail(self, message):
        self.failed += 1
        if self.printed < MESSAGE_LIMIT:
            print(f"{self.name}: FAIL {message}")
        elif self.printed == MESSAGE_LIMIT:
            print(f"{self.name}: further failures not printed")
        self.printed += 1

    def finish(self):
        print(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def run_checker(name, body, add_options=None):
    """Parses --run, runs body(run, options, tally) and exits with the
    checker's status. A check that cannot run is a failure."""
    parser = argparse.ArgumentParser(prog=name)
    parser.add_argument("--run", required=True, help="run directory")
    if add_options:
        add_options(parser)
    options = parser.parse_args()
    tally = Tally(name)
    try:
        body(Run(options.run), options, tally)
    except RunError as error:
        tally.fail(f"cannot run: {error}")
    except Exception:
        traceback.print_exc(file=sys.stdout)
        tally.fail("stopped by an internal error")
    if not tally.passed and not tally.failed:
        tally.fail("nothing was checked")
    sys.exit(tally.finish())
