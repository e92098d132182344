"""check_streams.py on dumps that the model writes itself."""

import os
import subprocess
import sys

import numpy as np

from rftmodel import dumps, regmap
from rftmodel.lane import run_lane
from check_streams import expected_rows

HERE = os.path.dirname(os.path.abspath(__file__))


def make_case(folder, cycles=6000):
    rng = np.random.default_rng(21)
    writes = []
    for slot in range(3):
        base = slot << 12
        writes.append((1, base | regmap.TRK_BIT_PERIOD, 0x240000 + 0x30000 * slot))
        writes.append((2, base | regmap.DET_TARGET, 32 | (16 << 8)))
        writes.append((3, base | regmap.DET_CFG, (5 << 8) | (8 << 4) | 2))
        writes.append((4, base | regmap.FIR_COEF_BASE + 16, 0x3F0))
        writes.append((5, base | regmap.TRK_CTRL, 0x3))
    writes.append((2000, (1 << 12) | regmap.TRK_PHASE_STEP, 0xE000))
    writes.append((3000, (2 << 12) | regmap.TRK_CTRL, 0x1 | (1 << 9)))
    writes.append((3500, (0 << 12) | regmap.DET_STAGE_WEIGHT, 0x48))
    writes.append((3501, (0 << 12) | regmap.DET_STAGE_TB0, 0x3E0))
    writes.append((3502, (0 << 12) | regmap.DET_COMMIT, 5))
    dumps.write_regs(os.path.join(folder, "regs.txt"), (1, 3, 10), writes)
    phase = np.arange(cycles) / 4.0
    signal = 50 * np.sign(np.sin(0.9 * phase)) + rng.normal(0, 6, cycles)
    adc = [(cycle, int(np.clip(round(signal[cycle]), -128, 127)), int(cycle % 4 == 3))
           for cycle in range(cycles)]
    dumps.write_rows(os.path.join(folder, "adc_l0.txt"), adc)
    replay = regmap.RegisterReplay(1, 3, 10, writes)
    streams = run_lane(adc, replay, 0)
    for name in ("fe", "itr", "eq", "bmu", "dec"):
        dumps.write_rows(os.path.join(folder, f"{name}_l0.txt"),
                         expected_rows(streams, name, cycles - 1))
    return streams


def run_check(folder, *extra):
    return subprocess.run([sys.executable, os.path.join(HERE, "check_streams.py"),
                           "--dir", str(folder), *extra],
                          capture_output=True, text=True, check=False)


def test_model_dumps_pass_and_every_stream_is_compared(tmp_path):
    streams = make_case(tmp_path)
    assert any(word.valid for word in streams.sova)
    result = run_check(tmp_path, "--expect", "fe,itr,eq,bmu,dec")
    assert result.returncode == 0, result.stdout
    for name in ("fe", "itr", "eq", "bmu", "dec"):
        line = next(text for text in result.stdout.splitlines() if text.startswith(name))
        assert int(line.split(": ")[1].split()[0]) > 100


def test_changed_word_is_reported(tmp_path):
    make_case(tmp_path)
    path = tmp_path / "eq_l0.txt"
    lines = path.read_text().splitlines()
    fields = lines[500].split()
    fields[2] = str(int(fields[2]) + 1)
    lines[500] = " ".join(fields)
    path.write_text("\n".join(lines) + "\n")
    result = run_check(tmp_path)
    assert result.returncode == 1
    assert "MISMATCH: eq lane 0 track" in result.stdout


def test_missing_word_and_late_cycle_are_reported(tmp_path):
    make_case(tmp_path)
    path = tmp_path / "dec_l0.txt"
    lines = path.read_text().splitlines()
    path.write_text("\n".join(lines[:100] + lines[101:]) + "\n")
    assert run_check(tmp_path).returncode == 1
    make_case(tmp_path)
    path = tmp_path / "itr_l0.txt"
    lines = path.read_text().splitlines()
    fields = lines[10].split()
    fields[0] = str(int(fields[0]) + 4)
    lines[10] = " ".join(fields)
    path.write_text("\n".join(lines) + "\n")
    result = run_check(tmp_path)
    assert result.returncode == 1
    assert run_check(tmp_path, "--no-cycles").returncode == 0


def test_missing_expected_file_fails(tmp_path):
    make_case(tmp_path)
    os.remove(tmp_path / "bmu_l0.txt")
    result = run_check(tmp_path, "--expect", "fe,bmu")
    assert result.returncode == 1
    assert "bmu_l0.txt: missing" in result.stdout
    os.remove(tmp_path / "adc_l0.txt")
    assert run_check(tmp_path).returncode == 1


def test_no_dumps_fail(tmp_path):
    make_case(tmp_path)
    for name in ("fe", "itr", "eq", "bmu", "dec"):
        os.remove(tmp_path / f"{name}_l0.txt")
    result = run_check(tmp_path)
    assert result.returncode == 1
    (tmp_path / "regs.txt").write_text("garbage\n")
    assert run_check(tmp_path).returncode == 1


def test_reset_in_mid_run(tmp_path):
    from rftmodel.lane import run_lane_epochs

    rng = np.random.default_rng(22)
    writes = []
    for begin in (1, 3003):
        for slot in range(2):
            base = slot << 12
            writes.append((begin, base | regmap.DET_TARGET, 32 | (16 << 8)))
            writes.append((begin + 1, base | regmap.TRK_CTRL, 0x3))
    cycles = 6000
    adc = [(cycle, int(np.clip(round(40 * np.sin(cycle / 7.0) + rng.normal(0, 3)), -128, 127)),
            int(cycle % 4 == 1)) for cycle in range(cycles)]
    resets = [(2990, 2997)]
    dumps.write_regs(tmp_path / "regs.txt", (1, 2, 10), writes)
    dumps.write_rows(tmp_path / "adc_l0.txt", adc)
    dumps.write_rows(tmp_path / "resets.txt", resets)
    stretches = run_lane_epochs(adc, writes, (1, 2, 10), 0, resets)
    assert len(stretches) == 2
    first_after = next(word for word in stretches[1].fe if word.valid)
    assert first_after.cycle > 2997 and first_after.slot == (first_after.cycle - 2997) % 4
    for name in ("fe", "itr", "eq", "bmu", "dec"):
        dumps.write_rows(tmp_path / f"{name}_l0.txt", expected_rows(stretches, name, cycles - 1))
    assert run_check(tmp_path).returncode == 0
    os.remove(tmp_path / "resets.txt")
    assert run_check(tmp_path).returncode == 1
