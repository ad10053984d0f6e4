import os
import shutil
import subprocess
import sys
import tempfile
import unittest

import numpy as np

from model import gsn_model, gsn_out
from model.gsn_regs import default_bank

HERE = os.path.dirname(os.path.abspath(__file__))
CASES_DIR = os.path.join(HERE, "..", "tests", "cases")
sys.path.insert(0, CASES_DIR)

import caselib  # noqa: E402
import cases  # noqa: E402


def read_beats(path):
    items = []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if fields[0] == "GAP":
                items.append(("gap", int(fields[1])))
            else:
                items.append(("beat", int(fields[0], 16), int(fields[1], 16), int(fields[2], 16)))
    return items


class CaseFilesTest(unittest.TestCase):
    @classmethod
    def setUpClass(cls):
        cls.root = tempfile.mkdtemp(prefix="gsn_cases_")
        for name in ("err_l_short_line", "map", "regs"):
            cases.make(name, os.path.join(cls.root, name))

    @classmethod
    def tearDownClass(cls):
        shutil.rmtree(cls.root)

    def case_path(self, name, file):
        return os.path.join(self.root, name, file)

    def test_config_keys(self):
        with open(self.case_path("map", "case.cfg")) as source:
            keys = [line.split()[0] for line in source]
        self.assertEqual(tuple(keys), caselib.CFG_KEYS)

    def test_streams_and_output(self):
        name = "err_l_short_line"
        left = read_beats(self.case_path(name, "left.txt"))
        right = read_beats(self.case_path(name, "right.txt"))
        beats = [item for item in right if item[0] == "beat"]
        self.assertEqual(len(beats), 3 * 64 * 24)
        self.assertEqual(sum(item[2] for item in beats), 3)
        self.assertEqual(len([item for item in left if item[0] == "beat"]), 3 * 64 * 24 - 24)
        with open(self.case_path(name, "expected_out.txt")) as source:
            words = [tuple(int(field, 16) for field in line.split()) for line in source]
        self.assertEqual(len(words), 3 * 64 * 24)
        self.assertEqual(sum(word[1] for word in words), 3)
        self.assertEqual(sum(word[2] for word in words), 3 * 24)

        # Frame 1 again, from its images padded by hand and the frame model alone.
        images = []
        for items in (left, right):
            frames, current = [], []
            for item in items:
                if item[0] != "beat":
                    continue
                if item[2] and current:
                    frames.append(current)
                    current = []
                current.append(item[1])
            frames.append(current)
            images.append(frames[1])
        line5 = images[0][5 * 64:5 * 64 + 40]
        padded = images[0][:5 * 64] + line5 + [line5[-1]] * 24 + images[0][5 * 64 + 40:]
        left_image = np.array(padded).reshape(24, 64)
        right_image = np.array(images[1]).reshape(24, 64)
        bank = default_bank(64, 24, 16, ENABLE=caselib.TODAY_ENABLE)
        result = gsn_model.process_frame(left_image, right_image, bank, 16,
                                         options=gsn_model.ModelOptions())
        expected = [word[0] for word in words[64 * 24:2 * 64 * 24]]
        self.assertEqual(result.words.ravel().tolist(), expected)

        with open(self.case_path(name, "expected_status.txt")) as source:
            status = {line.split()[1]: int(line.split()[2], 16) for line in source}
        # Random texture at 64 columns also overflows the run budget (bit 15).
        self.assertEqual(status["068"], 1 | 1 << 15)
        self.assertEqual(status["074"], 3)

    def test_map(self):
        with open(self.case_path("map", "expected_map.txt")) as source:
            entries = [tuple(int(field, 16) for field in line.split()) for line in source]
        self.assertEqual(len(entries), 64 * 24)
        with open(self.case_path("map", "expected_out.txt")) as source:
            words = [int(line.split()[0], 16) for line in source]
        last = words[64 * 24:]
        for address, word in entries:
            offset = address - cases.MAP_BASE
            y, x = offset // gsn_out.map_pitch(64), offset % gsn_out.map_pitch(64) // 4
            self.assertEqual(word, last[y * 64 + x])

    def test_regs_script(self):
        with open(self.case_path("regs", "apb.txt")) as source:
            lines = [line.split() for line in source]
        reads = {(fields[1], fields[2]) for fields in lines if fields[0] == "R"}
        self.assertIn(("000", "47534e01"), reads)
        self.assertIn(("004", "00180040"), reads)
        self.assertIn(("014", "00000f3c"), reads)
        self.assertIn(("00c", "00000000"), reads)
        self.assertIn(("028", "123456c0"), reads)
        self.assertNotIn("WAITFRAME", [fields[0] for fields in lines])


class CheckerTest(unittest.TestCase):
    def setUp(self):
        self.root = tempfile.mkdtemp(prefix="gsn_check_")
        self.case = os.path.join(self.root, "planes")
        cases.make("planes", self.case)
        shutil.copy(os.path.join(self.case, "expected_out.txt"), os.path.join(self.case, "observed_out.txt"))
        shutil.copy(os.path.join(self.case, "expected_lag.txt"), os.path.join(self.case, "lag.txt"))

    def tearDown(self):
        shutil.rmtree(self.root)

    def check(self):
        return subprocess.run([sys.executable, os.path.join(CASES_DIR, "check_case.py"), self.case],
                              capture_output=True, text=True)

    def edit(self, file, line_number, change):
        path = os.path.join(self.case, file)
        with open(path) as source:
            lines = source.readlines()
        lines[line_number] = change(lines[line_number])
        with open(path, "w") as out:
            out.writelines(lines)

    def test_pass(self):
        run = self.check()
        self.assertEqual(run.returncode, 0, run.stdout)
        self.assertIn("PASS", run.stdout)

    def test_word_mismatch(self):
        self.edit("observed_out.txt", 700, lambda line: ("%08x" % (int(line[:8], 16) ^ 0x10000)) + line[8:])
        self.assertEqual(self.check().returncode, 1)

    def test_luma_off_by_two(self):
        def change(line):
            word = int(line[:8], 16)
            luma = min((word >> 24) + 2, 255) if (word >> 24) < 250 else (word >> 24) - 2
            return "%08x" % ((word & 0xFFFFFF) | luma << 24) + line[8:]
        self.edit("observed_out.txt", 5, change)
        run = self.check()
        self.assertEqual(run.returncode, 1)
        self.assertIn("luma", run.stdout)

    def test_lag_step(self):
        def later(line):
            frame, row, lag = line.split()
            return f"{frame} {row} {int(lag) + 100}\n"
        self.edit("lag.txt", 30, later)
        run = self.check()
        self.assertEqual(run.returncode, 1)
        self.assertIn("lag", run.stdout)

    def shift_lags(self):
        """Row 11 leaves 60 cycles late and row 12 60 cycles early: a step of 120 between them."""
        def by(amount):
            def change(line):
                frame, row, lag = line.split()
                return f"{frame} {row} {int(lag) + amount}\n"
            return change
        self.edit("lag.txt", 11, by(60))
        self.edit("lag.txt", 12, by(-60))

    def test_lag_step_where_reach_advances(self):
        self.shift_lags()
        run = self.check()
        self.assertEqual(run.returncode, 1)
        self.assertIn("frame 0 row 12: lag moves by -120", run.stdout)

    def test_lag_step_at_a_stall(self):
        # Rows 11 and 12 share one reach, so no variation is promised between them.
        path = os.path.join(self.case, "model.npz")
        arrays = dict(np.load(path))
        arrays["reach_0"] = arrays["reach_0"].copy()
        arrays["reach_0"][12] = arrays["reach_0"][11]
        np.savez_compressed(path, **arrays)
        self.shift_lags()
        run = self.check()
        self.assertEqual(run.returncode, 0, run.stdout)

    def test_missing_files(self):
        os.remove(os.path.join(self.case, "lag.txt"))
        self.assertEqual(self.check().returncode, 2)
        os.remove(os.path.join(self.case, "observed_out.txt"))
        self.assertEqual(self.check().returncode, 2)

    def test_short_output(self):
        path = os.path.join(self.case, "observed_out.txt")
        with open(path) as source:
            lines = source.readlines()
        with open(path, "w") as out:
            out.writelines(lines[:-10])
        self.assertEqual(self.check().returncode, 1)


class ListTest(unittest.TestCase):
    def test_names(self):
        names = cases.names()
        self.assertIn("full_width", names)
        self.assertEqual(len(names), len(set(names)))
        for eye in "lr":
            for key in cases.ERRORS:
                self.assertIn(f"err_{eye}_{key}", names)
        self.assertTrue(all(name.endswith("_future") for name in names if "future" in name))


if __name__ == "__main__":
    unittest.main()
