"""Decoding of the boundary recorder's binary records."""

import numpy as np

from zmdv import recorder

WIDTHS = ([1, 7, 56, 57, 64, 130, 3], [12, 200], [33])
SEED = 4401


def encode(cycle, values):
    """One record as the recorder writes it with %u."""
    mask = 0
    payload = b""
    for group, value in sorted(values.items()):
        mask |= 1 << group
        nbytes = 4 * ((sum(WIDTHS[group]) + 31) // 32)
        payload += value.to_bytes(nbytes, "little")
    return cycle.to_bytes(8, "little") + mask.to_bytes(4, "little") + payload


def test_records_and_columns_agree_with_split(tmp_path):
    rng = np.random.default_rng(SEED)
    fields = [recorder.Fields([f"g{g}n{k}" for k in range(len(w))], w) for g, w in enumerate(WIDTHS)]
    sent = []
    for cycle in range(300):
        values = {}
        for group, widths in enumerate(WIDTHS):
            if rng.random() < 0.6:
                values[group] = int.from_bytes(rng.bytes(64), "little") & ((1 << sum(widths)) - 1)
        if values:
            sent.append((cycle, values))
    data = b"".join(encode(cycle, values) for cycle, values in sent)
    path = tmp_path / "test.rec"

    # write the file in two parts, the first ending inside a record
    cut = len(data) // 2 + 5
    path.write_bytes(data[:cut])
    reader = recorder.Reader(path, [sum(w) for w in WIDTHS])
    first = reader.records()
    with open(path, "ab") as handle:
        handle.write(data[cut:])
    got = first + reader.records()
    print(f"{len(sent)} records, {len(first)} read before the cut")
    assert got == sent

    # cut every net out of all rows at once
    batch = recorder.Reader(path, [sum(w) for w in WIDTHS])
    cycles, groups = batch.batches()
    assert cycles == [cycle for cycle, _ in sent]
    for group, (numbers, rows) in groups.items():
        columns = fields[group].columns(rows)
        for row, number in enumerate(numbers):
            expected = fields[group].split(sent[number][1][group])
            assert {name: column[row] for name, column in columns.items()} == expected
    print(f"columns of {sum(len(n) for n, _ in groups.values())} group rows equal the split values")
