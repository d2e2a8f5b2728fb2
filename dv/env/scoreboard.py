import logging
from collections import Counter
from dataclasses import replace


log = logging.getLogger("cocotb.scoreboard")

FIELDS = ("kind", "target", "status", "runs", "cause", "online", "reserved", "detail")


def compare(records, expected, checks=None, online=None):
    """Problems found when every expected entry must have exactly one record matching the prediction.

    expected maps an entry to a ResultRecord. checks maps an entry to a function that
    returns a list of problems for that entry's record, for fields the model cannot predict
    exactly; fields it covers are then skipped in the plain comparison."""
    checks = checks or {}
    problems = []
    counts = Counter(record.entry for record in records)
    for entry in sorted(set(expected) | set(counts)):
        if entry not in expected:
            problems.append(f"entry {entry}: unexpected record")
        elif counts[entry] != 1:
            problems.append(f"entry {entry}: {counts[entry]} records, expected exactly one")
    for record in records:
        log.info("record   %s", record.describe())
        want = expected.get(record.entry)
        if want is None:
            continue
        if online is not None:
            want = replace(want, online=int(online))
        log.info("expected %s", want.describe())
        skip = ()
        if record.entry in checks:
            skip, check = checks[record.entry]
            problems += [f"entry {record.entry}: {problem}" for problem in check(record)]
        for name in FIELDS:
            if name in skip:
                continue
            seen = getattr(record, name)
            wanted = getattr(want, name)
            if seen != wanted:
                problems.append(f"entry {record.entry}: {name} is {seen:#x}, expected {wanted:#x}")
    return problems


def assert_records(records, expected, checks=None, online=None):
    problems = compare(records, expected, checks, online)
    assert not problems, "result records differ from the model:\n  " + "\n  ".join(problems)
