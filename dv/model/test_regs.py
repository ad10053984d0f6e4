import unittest

from model import gsn_regs
from model.gsn_regs import ADDRESS, RegisterFile, default_bank, load_bank, reset_values


class ClampTest(unittest.TestCase):
    def test_defaults(self):
        bank = default_bank(64, 24, 16)
        self.assertEqual((bank.p1, bank.p2, bank.input_bits, bank.path_en), (10, 120, 8, 0xF))
        self.assertTrue(bank.uniq_en and bank.lrc_en and bank.refine_en and bank.subpix_en)
        self.assertFalse(bank.rect_en or bank.temporal_en or bank.map_en)

    def test_clamps_in_order(self):
        values = reset_values(64, 24, 16)
        values.update(P1=255, P2=255, INPUT_BITS=3, SEARCH_OFFSET=4095)
        bank = load_bank(values, 16)
        self.assertEqual((bank.p1, bank.p2, bank.input_bits, bank.search_offset), (193, 193, 8, 4079))
        values.update(P1=200, P2=100, INPUT_BITS=15)
        bank = load_bank(values, 128)
        self.assertEqual((bank.p1, bank.p2, bank.input_bits), (100, 100, 12))
        values.update(P1=0, P2=0, SEARCH_OFFSET=3967)
        bank = load_bank(values, 128)
        self.assertEqual((bank.p1, bank.p2, bank.search_offset), (0, 0, 3967))


class ApbTest(unittest.TestCase):
    def setUp(self):
        self.regs = RegisterFile(1920, 1200, 128)

    def test_read_only(self):
        self.assertEqual(self.regs.read(0x000), (0x47534E01, False))
        self.assertEqual(self.regs.read(0x004), (1920 | 1200 << 16, False))
        self.assertEqual(self.regs.read(0x008), (128, False))
        self.assertEqual(self.regs.write(0x000, 0, 0xF), (False, True))
        self.assertEqual(self.regs.read(0x000)[0], 0x47534E01)

    def test_unmapped(self):
        for address in (0x00C, 0x054, 0x05C, 0x06C, 0x08C, 0xFFC):
            self.assertEqual(self.regs.read(address), (0, True))
            self.assertEqual(self.regs.write(address, 0xFFFFFFFF), (False, True))

    def test_low_address_bits_ignored(self):
        self.assertEqual(self.regs.read(0x017)[0], 0xF3C)

    def test_strobes_and_masks(self):
        self.regs.write(ADDRESS["ENABLE"], 0xFFFFFFFF, 0b0010)
        self.assertEqual(self.regs.read(ADDRESS["ENABLE"])[0], 0xF3C)
        self.regs.write(ADDRESS["ENABLE"], 0x00000500, 0b0010)
        self.assertEqual(self.regs.read(ADDRESS["ENABLE"])[0], 0x53C)
        self.regs.write(ADDRESS["MAP_BASE"], 0x123456FF)
        self.assertEqual(self.regs.read(ADDRESS["MAP_BASE"])[0], 0x123456C0)
        self.regs.write(ADDRESS["TEMPORAL_BONUS"], 0xFF)
        self.assertEqual(self.regs.read(ADDRESS["TEMPORAL_BONUS"])[0], 0x3F)

    def test_commit(self):
        self.regs.write(ADDRESS["P1"], 33)
        self.assertEqual(self.regs.committed["P1"], 10)
        self.regs.write(ADDRESS["CTRL"], 1)
        self.assertTrue(self.regs.go)
        self.assertEqual(self.regs.committed["P1"], 33)
        self.regs.write(ADDRESS["P1"], 44)
        self.regs.write(ADDRESS["CTRL"], 0)
        self.assertFalse(self.regs.go)
        self.assertEqual(self.regs.committed["P1"], 33)
        self.assertEqual(self.regs.read(ADDRESS["STATUS"])[0], 0)

    def test_w1c_and_counters(self):
        self.regs.raise_error(gsn_regs.ERROR_BITS["R_LONG_LINE"])
        self.regs.raise_error(gsn_regs.ERROR_BITS["SOF_UNPAIRED"])
        self.assertEqual(self.regs.read(ADDRESS["ERROR_STATUS"])[0], 0x120)
        self.assertEqual(self.regs.read(ADDRESS["IRQ_STATUS"])[0], 2)
        self.regs.write(ADDRESS["ERROR_STATUS"], 0x100, 0b0001)
        self.assertEqual(self.regs.read(ADDRESS["ERROR_STATUS"])[0], 0x120)
        self.regs.write(ADDRESS["ERROR_STATUS"], 0x100, 0b0010)
        self.assertEqual(self.regs.read(ADDRESS["ERROR_STATUS"])[0], 0x020)
        self.regs.count("FRAME_COUNT", 3)
        self.regs.write(ADDRESS["FRAME_COUNT"], 0x55, 0)
        self.assertEqual(self.regs.read(ADDRESS["FRAME_COUNT"])[0], 0)
        self.regs.values["MAP_DROPS"] = 0xFFFFFFFF
        self.regs.count("MAP_DROPS")
        self.assertEqual(self.regs.read(ADDRESS["MAP_DROPS"])[0], 0xFFFFFFFF)

    def test_irq_lines(self):
        self.regs.raise_error(0)
        self.assertFalse(self.regs.irq("error"))
        self.regs.write(ADDRESS["IRQ_ENABLE"], 2)
        self.assertTrue(self.regs.irq("error"))
        self.assertFalse(self.regs.irq("done"))


if __name__ == "__main__":
    unittest.main()
