"""ber.py on dumps written from the float model and a plant of its own."""

import os
import subprocess
import sys

import numpy as np

from rftmodel import dumps, floatdet, plant, regmap

HERE = os.path.dirname(os.path.abspath(__file__))
TARGET = (32, 16, -12)


def make_case(folder, corrupt=0.0, bits_per_sector=6000, sectors=4, engine=False):
    rng = np.random.default_rng(31)
    writes = [(1, (slot << 12) | regmap.DET_TARGET,
               (TARGET[0] & 0xFF) | ((TARGET[1] & 0xFF) << 8) | ((TARGET[2] & 0xFF) << 16))
              for slot in range(4)]
    if engine:
        # CTX_EN, K = 8, MIN_COUNT = 8, and the Euclidean weight of the store
        writes += [(2, (slot << 12) | regmap.STAT_CFG, 0x8081) for slot in range(4)]
        writes += [(2, (slot << 12) | regmap.DET_CFG, 0x582) for slot in range(4)]
    dumps.write_regs(os.path.join(folder, "regs.txt"), (1, 4, 10), writes)
    rows = []
    for slot in range(4):
        written = {}
        stream = [rng.integers(0, 2, 300)]
        for sector in range(sectors):
            written[sector] = rng.integers(0, 2, bits_per_sector)
            stream += [written[sector], rng.integers(0, 2, 200)]
        bits = np.concatenate(stream)
        unit = np.array(TARGET, float) / 32.0
        samples = plant.read_back(bits, 2.0, 0.08, 0.12, rng)
        coefs, delay = plant.design_equalizer(samples[:4000], bits[:4000], unit)
        y = np.clip(np.round(32 * plant.equalize(samples, coefs, delay)), -128, 127)
        stats = floatdet.train_statistics(y[:6000], bits[:6000], TARGET)
        decided = floatdet.detect(y, TARGET, stats)
        flip = rng.random(len(decided)) < corrupt
        decided = np.where(flip, 1 - decided, decided)
        rows += [(100 + 4 * index + slot, slot, int(bit), 15, int(value), 0)
                 for index, (bit, value) in enumerate(zip(decided, y))]
        with open(os.path.join(folder, f"written_t{slot}.txt"), "w", encoding="ascii") as handle:
            for sector, values in written.items():
                handle.write(f"{sector} {''.join(str(bit) for bit in values)}\n")
    rows.sort()
    dumps.write_rows(os.path.join(folder, "dec_l0.txt"), rows)


def run_ber(folder, *extra):
    return subprocess.run([sys.executable, os.path.join(HERE, "ber.py"), "--dir", str(folder),
                           "--min-bits", "10000", "--train-bits", "6000",
                           "--goal-band", "1000", *extra],
                          capture_output=True, text=True, check=False)


def test_model_decisions_pass(tmp_path):
    make_case(tmp_path)
    result = run_ber(tmp_path)
    assert result.returncode == 0, result.stdout
    assert len([line for line in result.stdout.splitlines() if line[:5].strip().isdigit()]) == 4


def test_worse_decisions_fail(tmp_path):
    make_case(tmp_path, corrupt=0.01)
    result = run_ber(tmp_path)
    assert result.returncode == 1
    assert "rate ratio" in result.stdout


def test_missing_track_and_short_run_fail(tmp_path):
    make_case(tmp_path)
    assert run_ber(tmp_path, "--min-bits", "500000").returncode == 1
    os.remove(tmp_path / "written_t3.txt")
    assert run_ber(tmp_path).returncode == 1


def test_reliability_check_judges_only_full_bins():
    import ber

    bits = np.zeros(16, dtype=int)
    errors = np.zeros(16, dtype=int)
    bits[[3, 8, 15]] = [5000, 20000, 400000]
    errors[[3, 8, 15]] = [400, 200, 40]
    bits[1], errors[1] = 10, 9
    lines, failures = ber.reliability_report(bits, errors)
    assert not failures
    assert "too few bits to judge" in lines[1] and "too few" not in lines[3]
    # a rise beyond two standard errors fails, and so does a flat top
    errors[15] = 8000
    assert any("rises" in failure for failure in ber.reliability_report(bits, errors)[1])
    only = np.zeros(16, dtype=int)
    only[15] = 100000
    assert ber.reliability_report(only, np.zeros(16, dtype=int))[1]


def test_setting_of_the_run_must_match_the_calibration(tmp_path):
    make_case(tmp_path)
    (tmp_path / "ber_plan.txt").write_text("600000 0.0500\n")
    setting = tmp_path / "setting.txt"
    setting.write_text("0.0500\n")
    assert "the runs used" not in run_ber(tmp_path, "--setting", str(setting)).stdout
    setting.write_text("0.0530\n")
    result = run_ber(tmp_path, "--setting", str(setting))
    assert result.returncode == 1 and "the runs used" in result.stdout


def test_engine_model_runs_when_the_engine_is_on(tmp_path):
    make_case(tmp_path, engine=True)
    result = run_ber(tmp_path)
    assert result.returncode == 0, result.stdout
    rows = [line.split() for line in result.stdout.splitlines() if line[:5].strip().isdigit()]
    assert len(rows) == 4
    # the engine model differs from the batch-trained detector, but not by much
    assert all(float(row[3]) > 0 and float(row[5]) > 0 for row in rows)


def test_short_plan_is_reported(tmp_path):
    make_case(tmp_path)
    (tmp_path / "ber_plan.txt").write_text("20000 0.05\n")
    result = subprocess.run([sys.executable, os.path.join(HERE, "ber.py"), "--dir", str(tmp_path),
                             "--train-bits", "6000", "--goal-band", "1000"],
                            capture_output=True, text=True, check=False)
    assert "short run" in result.stdout
    (tmp_path / "ber_plan.txt").write_text("600000 0.05\n")
    result = subprocess.run([sys.executable, os.path.join(HERE, "ber.py"), "--dir", str(tmp_path),
                             "--train-bits", "6000", "--goal-band", "1000"],
                            capture_output=True, text=True, check=False)
    assert result.returncode == 1 and "500000 needed" in result.stdout
