import unittest

import numpy as np

from model import gsn_out


class WordTest(unittest.TestCase):
    def test_fields(self):
        word = gsn_out.output_words(np.array([0x1234]), np.array([0xAB]), np.array([0xCD]))
        self.assertEqual(int(word[0]), 0xCDAB1234)


class MapTest(unittest.TestCase):
    def test_pitch(self):
        self.assertEqual(gsn_out.map_pitch(1920), 7680)
        self.assertEqual(gsn_out.map_pitch(64), 256)
        self.assertEqual(gsn_out.map_pitch(68), 320)
        self.assertEqual(gsn_out.map_address(0x1000, 68, 3, 2), 0x1000 + 640 + 12)

    def test_bursts_and_strobes(self):
        words = np.arange(68 * 2, dtype=np.uint32).reshape(2, 68) + 0x100
        bursts = gsn_out.map_bursts(words, 0x4000)
        self.assertEqual(len(bursts), 10)
        self.assertEqual([address for address, _ in bursts[:5]], [0x4000 + 64 * k for k in range(5)])
        address, beats = bursts[4]
        self.assertEqual([strb for _, strb in beats], [0xFFFF, 0, 0, 0])
        self.assertEqual(beats[0][0], sum(int(words[0, 64 + k]) << (32 * k) for k in range(4)))
        # beat k carries the words at byte offsets 16k .. 16k + 15
        self.assertEqual(bursts[5][1][1][0] & 0xFFFFFFFF, int(words[1, 4]))
        memory = gsn_out.apply_bursts({}, bursts)
        self.assertEqual(len(memory), 68 * 2)
        np.testing.assert_array_equal(gsn_out.read_map(memory, 0x4000, 68, 2), words)
        with self.assertRaises(KeyError):
            gsn_out.read_map(memory, 0x8000, 68, 2)


if __name__ == "__main__":
    unittest.main()
