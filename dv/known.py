"""Known-issues list shared by the test runners."""

import pathlib
import re

KNOWN_ISSUES = pathlib.Path(__file__).resolve().parent.parent / "doc" / "known_issues.rst"
ITEM = re.compile(r"^- ``([^`]+)``")


def known_failures():
    """Return the ids listed in the known-issues list."""
    if not KNOWN_ISSUES.exists():
        raise SystemExit(f"missing {KNOWN_ISSUES}")
    ids = set()
    for line in KNOWN_ISSUES.read_text().splitlines():
        match = ITEM.match(line)
        if match:
            ids.add(match.group(1))
    return ids


def summarize(results):
    """Print one line per result and the closing count; return the exit code.

    results maps a test id to (passed, detail).
    """
    known = known_failures()
    failed = 0
    passed = 0
    for test_id, (ok, detail) in sorted(results.items()):
        if ok:
            passed += 1
            print(f"PASS {test_id} {detail}".rstrip())
        elif test_id in known:
            print(f"KNOWN-FAIL {test_id} {detail} (listed in doc/known_issues.rst)".rstrip())
        else:
            failed += 1
            print(f"FAIL {test_id} {detail}".rstrip())
    known_count = sum(1 for test_id, (ok, _) in results.items() if not ok and test_id in known)
    if known_count:
        print(f"known failures: {known_count}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0
