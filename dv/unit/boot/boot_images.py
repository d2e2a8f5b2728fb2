"""Random flash records, legal for a build, and single-field faults."""

from boot_model import (
    COMMON_FIELDS, KIND_FIELDS, KIND_LBIST, KIND_MBIST, KIND_TRACE, KIND_TRIM, MAX_PATTERNS,
    RECORD_MICROCODE, RECORD_RANGE_MASK, RECORD_SIGNATURES, RECORD_TEST, RECORD_TRIM_TABLE,
    RECORD_XMASK, fields_of, flip_bit, pack, range_entry, record, test_payload, unpack)


def random_common(rng, build, kind):
    online = rng.random() < 0.3 if build.online_en else False
    offline = 1 if not online else rng.randrange(2)
    target = rng.randrange(16) if kind in (KIND_LBIST, KIND_MBIST) else 0
    return {
        "target": target,
        "offline": int(offline),
        "online": int(online),
        "retry": rng.randrange(2),
        "weight": rng.randrange(256),
        "watchdog": rng.randrange(1, 1 << 16),
    }


def random_lbist(rng):
    k = rng.randrange(0, 9)
    chain = rng.randrange(max(1, -(-8 // (1 << k))), 513)
    intervals = rng.randrange(1, 33)
    low = (intervals - 1) * (1 << k) + 1
    high = min(intervals * (1 << k), MAX_PATTERNS)
    return {
        "seed": rng.randrange(1, 1 << 64),
        "patterns": rng.randrange(low, high + 1),
        "chain_length": chain,
        "interval_log": k,
        "sig_base": rng.randrange(0, 256 - intervals + 1),
        "two_pulses": rng.randrange(2),
        "at_speed": rng.randrange(2),
    }


def random_mbist(rng, build):
    address_bits = rng.randrange(1, 13)
    first = rng.randrange(16)
    return {
        "program_start": rng.randrange(32),
        "builtin_program": rng.randrange(2),
        "first_macro": first,
        "last_macro": rng.randrange(first, 16),
        "address_bits": address_bits,
        "column_bits": rng.randrange(0, address_bits + 1),
        "fast_row": rng.randrange(2),
        "background": rng.randrange(4),
        "data_width": rng.randrange(1, 145),
        "read_latency": rng.randrange(1, 4),
        "repair_enable": rng.randrange(2) if build.repair_en else 0,
    }


def random_trim(rng):
    return {
        "target_count": rng.randrange(1, 1 << 20),
        "window": rng.randrange(256, 65537),
        "reciprocal": rng.randrange(1 << 16),
        "tolerance": rng.randrange(1 << 12),
    }


def random_trace(rng):
    osc_low = rng.randrange(1 << 20)
    pll_low = rng.randrange(1 << 20)
    return {
        "osc_low": osc_low,
        "osc_high": rng.randrange(osc_low, 1 << 20),
        "pll_low": pll_low,
        "pll_high": rng.randrange(pll_low, 1 << 20),
        "window": rng.randrange(256, 65537),
        "samples": rng.randrange(3, 256),
    }


def random_test(rng, build, offline=None):
    kinds = [KIND_LBIST, KIND_MBIST] + ([KIND_TRIM, KIND_TRACE] if build.osc_en else [])
    kind = rng.choice(kinds)
    fields = random_common(rng, build, kind)
    if offline is not None:
        fields["offline"] = int(offline)
        if not offline:
            fields["online"] = 1
    if kind == KIND_LBIST:
        fields.update(random_lbist(rng))
    elif kind == KIND_MBIST:
        fields.update(random_mbist(rng, build))
    elif kind == KIND_TRIM:
        fields.update(random_trim(rng))
    else:
        fields.update(random_trace(rng))
    return record(RECORD_TEST, payload=test_payload(kind, **fields), reserved=rng.randrange(256))


def random_data(rng, build):
    kinds = [RECORD_SIGNATURES, RECORD_MICROCODE, RECORD_XMASK, RECORD_RANGE_MASK]
    if build.osc_en:
        kinds.append(RECORD_TRIM_TABLE)
    kind = rng.choice(kinds)
    payload = rng.randrange(1 << 192)
    if kind == RECORD_SIGNATURES:
        count = rng.randrange(1, 4)
        return record(kind, rng.randrange(0, 256 - count + 1), count, payload)
    if kind == RECORD_MICROCODE:
        count = rng.randrange(1, 9)
        return record(kind, rng.randrange(0, 32 - count + 1), count, payload)
    if kind == RECORD_XMASK:
        return record(kind, rng.randrange(16), rng.randrange(256), payload)
    if kind == RECORD_RANGE_MASK:
        count = rng.randrange(1, 4)
        entries = 0
        for slot in range(3):
            first = rng.randrange(1 << 24)
            entry = range_entry(first, rng.randrange(first, 1 << 24), rng.randrange(128), rng.randrange(16),
                                rng.randrange(2))
            entries |= entry << 64 * slot
        return record(kind, rng.randrange(0, 16 - count + 1), count, entries)
    return record(kind, rng.randrange(256), rng.randrange(256), payload)


def random_records(rng, build, count, offline_limit=64):
    """count legal records, about half of them tests, at most offline_limit off-line."""
    records = []
    offline_tests = 0
    for _ in range(count):
        full = offline_tests >= offline_limit
        if rng.random() < 0.5 and (build.online_en or not full):
            unit = random_test(rng, build, offline=False if full else None)
            if unpack(COMMON_FIELDS, fields_of(unit)["payload"])["offline"]:
                offline_tests += 1
        else:
            unit = random_data(rng, build)
        records.append(unit)
    return records


def with_test_fields(unit, **fields):
    """The test record with some descriptor fields replaced, resealed."""
    values = fields_of(unit)
    payload = values["payload"]
    kind = unpack(COMMON_FIELDS, payload)["kind"]
    common = {name: value for name, value in fields.items() if name in COMMON_FIELDS}
    specific = {name: value for name, value in fields.items() if name not in COMMON_FIELDS}
    payload = pack(COMMON_FIELDS, common, payload)
    payload = pack(KIND_FIELDS[kind], specific, payload)
    return record(values["kind"], values["index"], values["count"], payload,
                  int.from_bytes(unit[3:4], "little"))


def with_record_fields(unit, **fields):
    values = fields_of(unit)
    values.update(fields)
    return record(values["kind"], values["index"], values["count"], values["payload"],
                  int.from_bytes(unit[3:4], "little"))


def test_faults(build):
    """Descriptor changes that break exactly one rule, by test kind."""
    faults = {
        KIND_LBIST: [
            {"seed": 0},
            {"patterns": 0},
            {"patterns": MAX_PATTERNS + 1, "interval_log": 20, "sig_base": 0},
            {"chain_length": 0},
            {"chain_length": 513},
            {"interval_log": 21, "chain_length": 8},
            {"chain_length": 3, "interval_log": 1},
            {"chain_length": 1, "interval_log": 2},
            {"patterns": 1000, "interval_log": 6, "sig_base": 250, "chain_length": 8},
            {"watchdog": 0},
            {"offline": 0, "online": 0},
        ],
        KIND_MBIST: [
            {"address_bits": 0, "column_bits": 0},
            {"address_bits": 13},
            {"address_bits": 4, "column_bits": 5},
            {"first_macro": 9, "last_macro": 8},
            {"data_width": 0},
            {"data_width": 145},
            {"read_latency": 0},
            {"watchdog": 0},
        ],
        KIND_TRIM: [
            {"window": 255},
            {"window": 65537},
            {"target_count": 0},
        ],
        KIND_TRACE: [
            {"window": 255},
            {"window": 65537},
            {"samples": 2},
            {"osc_low": 5, "osc_high": 4},
            {"pll_low": 7, "pll_high": 6},
        ],
    }
    if not build.repair_en:
        faults[KIND_MBIST].append({"repair_enable": 1})
    if not build.online_en:
        faults[KIND_LBIST].append({"online": 1})
    return faults


def data_faults(build):
    faults = [
        (RECORD_SIGNATURES, {"count": 0}),
        (RECORD_SIGNATURES, {"count": 4, "index": 0}),
        (RECORD_SIGNATURES, {"count": 2, "index": 255}),
        (RECORD_MICROCODE, {"count": 0}),
        (RECORD_MICROCODE, {"count": 9, "index": 0}),
        (RECORD_MICROCODE, {"count": 8, "index": 25}),
        (RECORD_XMASK, {"index": 16}),
        (RECORD_XMASK, {"index": 200}),
        (RECORD_RANGE_MASK, {"count": 0}),
        (RECORD_RANGE_MASK, {"count": 4, "index": 0}),
        (RECORD_RANGE_MASK, {"count": 3, "index": 14}),
    ]
    return faults


def break_record(rng, build, unit):
    """One random fault in a legal record: a rule broken, a flipped bit or a bad type."""
    choice = rng.random()
    if choice < 0.15:
        return flip_bit(unit, rng.randrange(256))
    if choice < 0.25:
        return with_record_fields(unit, kind=rng.choice([0x00, 0x07, 0x08, 0x41, 0xFF]))
    values = fields_of(unit)
    if values["kind"] == RECORD_TEST:
        kind = unpack(COMMON_FIELDS, values["payload"])["kind"]
        options = test_faults(build)[kind]
        return with_test_fields(unit, **rng.choice(options))
    options = [change for kind, change in data_faults(build) if kind == values["kind"]]
    if values["kind"] == RECORD_RANGE_MASK:
        slot = rng.randrange(3)
        bad = range_entry(10, 9, 0, 0, 1) << 64 * slot
        keep = values["payload"] & ~(((1 << 64) - 1) << 64 * slot)
        options.append({"payload": keep | bad})
    if not options:
        return flip_bit(unit, rng.randrange(256))
    return with_record_fields(unit, **rng.choice(options))
