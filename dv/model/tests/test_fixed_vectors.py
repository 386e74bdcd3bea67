import os

from rdm_model.fixed import dec, vectors


def rows(path):
    with open(path) as src:
        return [line.split() for line in src if line.strip() and not line.startswith("#")]


def test_chan_case_files(tmp_path):
    vectors.main(["chan", "--seed", "3", "--out", str(tmp_path), "--case", "freq_change"])
    assert len(rows(tmp_path / "input.txt")) == 6144
    events = rows(tmp_path / "events.txt")
    assert [int(e[0]) for e in events] == [0, 1999, 3001] and events[2][6] == "1"
    out = rows(tmp_path / "out_2.txt")
    applies = [r for r in out if r[0] == "1"]
    assert [int(r[1]) for r in applies] == [0, 1999, 3001]
    assert all(len(r) == 4 for r in out)
    assert len(rows(tmp_path / "mix_2.txt")) == 6143
    assert int(rows(tmp_path / "spacing.txt")[0][0]) == 17


def test_dec_jobs_round_trip(tmp_path):
    vectors.main(["dec", "--seed", "4", "--out", str(tmp_path)])
    for case in ("shapes", "noisy", "erasures", "ties", "interleaved"):
        lines = rows(tmp_path / case / "jobs.txt")
        jobs = []
        n = 0
        while n < len(lines):
            kind = lines[n][0]
            if kind == "BLOCK":
                ch, half, r, c = (int(v) for v in lines[n][1:])
                cells = [tuple(int(v) for v in line) for line in lines[n + 1:n + 1 + r * c]]
                jobs.append(("BLOCK", ch, half, r, c, cells))
                n += 1 + r * c
            else:
                jobs.append((kind,) + tuple(int(v) for v in lines[n][1:]))
                n += 1
        expected = [" ".join(r) for r in rows(tmp_path / case / "out.txt")]
        assert vectors.decoder_output(jobs) == expected
    shapes = rows(tmp_path / "shapes" / "jobs.txt")
    sizes = {(int(r[3]), int(r[4])) for r in shapes if r[0] == "BLOCK"}
    assert {(1, 16), (16, 1), (16, 16), (4, 4)} <= sizes
    assert dec.PRED.shape == (16, 4)


def test_top_single_files(tmp_path):
    vectors.main(["top", "--seed", "5", "--out", str(tmp_path), "--case", "single"])
    names = set(os.listdir(tmp_path))
    assert {"samples.txt", "apb.txt", "expected_0.txt", "stamps_0.txt", "spacing.txt"} <= names
    apb = rows(tmp_path / "apb.txt")
    assert apb[0] == ["0", "R", "0", str(0x52444D01)]
    assert ["0", "W", "20", str(256)] in apb
    with open(tmp_path / "expected_0.txt") as src:
        text = src.read()
    bursts = [b for b in text.split("\n\n") if b.strip()]
    assert len(bursts) == 2
    for burst in bursts:
        words = [line.split() for line in burst.splitlines() if not line.startswith("#")]
        assert int(words[0][1]) & 64 and words[-1][2] == "1"
    assert rows(tmp_path / "stamps_0.txt") == [["1"]]
