"""Bit flips in the RAM macro models of a tile, reached through the hierarchy of a top's u_tile."""

NUM_BANKS = 8
NUM_WAYS = 16
LINE_BYTES = 64
ROW_BYTES = 32
MACRO_DEPTH = 256
WIDE_W = 256
NARROW_W = 32
TAG_MACRO_ROWS = 64
TAG_MACRO_W = 64
STATE_W = 3
TAG_CHECK_W = 7
DATA_CHECK_W = 8
WORD_W = 64
WORDS_PER_ROW = 4
ROW_CODE_W = WIDE_W + WORDS_PER_ROW * DATA_CHECK_W


def code_positions(count):
    """Codeword positions of the data bits, skipping the powers of two."""
    positions = []
    candidate = 1
    while len(positions) < count:
        if candidate & (candidate - 1):
            positions.append(candidate)
        candidate += 1
    return positions


def secded_encode(data, data_w, check_w):
    """Extended Hamming check bits: check_w - 1 Hamming bits with the overall parity on top."""
    hamming = 0
    for index, position in enumerate(code_positions(data_w)):
        if data >> index & 1:
            hamming ^= position
    hamming &= (1 << (check_w - 1)) - 1
    parity = (bin(data).count("1") + bin(hamming).count("1")) & 1
    return parity << (check_w - 1) | hamming


def secded_judge(data, check, data_w, check_w):
    """'clean', 'corrected' or 'uncorrectable' for one stored word and its check bits."""
    expected = secded_encode(data, data_w, check_w)
    low = (1 << (check_w - 1)) - 1
    syndrome = (expected ^ check) & low
    parity = ((expected ^ check) >> (check_w - 1) & 1) ^ (bin(syndrome).count("1") & 1)
    if parity:
        return "corrected"
    return "uncorrectable" if syndrome else "clean"


class RamInjector:
    """Flips and reads stored bits of the data rows and tag entries of one tile.

    A data half row is 256 data bits with four check bytes above them, at {bank set, way} of the half that
    holds its row. A tag RAM row holds the 16 entries of a bank set side by side, each {check, state, tag}.
    Writes through VPI land at the end of the time step, so a caller waits a clock edge before it relies
    on a flip.
    """

    def __init__(self, top, sets):
        self.tile = top.u_tile
        self.sets = sets
        self.sets_per_bank = sets // NUM_BANKS
        self.set_bits = sets.bit_length() - 1
        self.tag_bits = 39 - 6 - self.set_bits
        self.entry_w = STATE_W + self.tag_bits + TAG_CHECK_W

    # ADDRESSES
    def line_place(self, addr):
        """(bank, bank set, row) of a tile address."""
        set_index = (addr >> 6) & (self.sets - 1)
        return set_index % NUM_BANKS, set_index // NUM_BANKS, (addr >> 5) & 1

    def ram_location(self, addr, way, word=0):
        """Error log address of a data word, {way, set, row, word, 3'b0}, as the banks report it."""
        set_index = (addr >> 6) & (self.sets - 1)
        row = (addr >> 5) & 1
        return (way << (6 + self.set_bits)) | (set_index << 6) | (row << 5) | (word << 3)

    def entry_location(self, bank, bank_set, way):
        """Error log address of a tag entry found by the scrubber, {way, set, 6'b0}."""
        return (way << (6 + self.set_bits)) | ((bank_set * NUM_BANKS + bank) << 6)

    # DATA ROWS
    def _data_cells(self, addr, way):
        bank, bank_set, row = self.line_place(addr)
        half_addr = bank_set * NUM_WAYS + way
        ram = self.tile.g_bank[bank].u_data_bank.g_half[row].u_ram.g_macros
        block = ram.g_row[half_addr // MACRO_DEPTH]
        index = half_addr % MACRO_DEPTH
        return block.g_wide[0].u_macro.mem[index], block.g_narrow[0].u_macro.mem[index]

    def read_row(self, addr, way):
        """The stored codeword of the row holding addr: data in bits 255:0, check bytes above."""
        wide, narrow = self._data_cells(addr, way)
        return int(narrow.value) << WIDE_W | int(wide.value)

    def flip_row(self, addr, way, bits):
        """Flip codeword bits of the row holding addr: 0..255 data, 256..287 the check bytes."""
        wide, narrow = self._data_cells(addr, way)
        data = int(wide.value)
        check = int(narrow.value)
        for bit in bits:
            if bit < WIDE_W:
                data ^= 1 << bit
            else:
                check ^= 1 << (bit - WIDE_W)
        wide.value = data
        narrow.value = check

    def flip_word(self, addr, way, word, count):
        """Flip count data bits (1 or 2) of one 64-bit word of the row holding addr."""
        self.flip_row(addr, way, [word * WORD_W + 13 + 17 * index for index in range(count)])

    def judge_row(self, code):
        """Per word 'clean', 'corrected' or 'uncorrectable'."""
        verdicts = []
        for word in range(WORDS_PER_ROW):
            data = code >> (word * WORD_W) & ((1 << WORD_W) - 1)
            check = code >> (WIDE_W + word * DATA_CHECK_W) & ((1 << DATA_CHECK_W) - 1)
            verdicts.append(secded_judge(data, check, WORD_W, DATA_CHECK_W))
        return verdicts

    # TAG ENTRIES
    def _tag_columns(self, bank):
        ram = self.tile.g_bank[bank].u_tag_pipe.u_tag_ram.g_macros
        return ram, (NUM_WAYS * self.entry_w + TAG_MACRO_W - 1) // TAG_MACRO_W

    def _read_set(self, bank, bank_set):
        ram, columns = self._tag_columns(bank)
        block = ram.g_row[bank_set // TAG_MACRO_ROWS]
        word = 0
        for column in range(columns):
            word |= int(block.g_col[column].u_macro.mem[bank_set % TAG_MACRO_ROWS].value) << (column * TAG_MACRO_W)
        return word

    def _write_set(self, bank, bank_set, word):
        ram, columns = self._tag_columns(bank)
        block = ram.g_row[bank_set // TAG_MACRO_ROWS]
        for column in range(columns):
            cell = block.g_col[column].u_macro.mem[bank_set % TAG_MACRO_ROWS]
            cell.value = (word >> (column * TAG_MACRO_W)) & ((1 << TAG_MACRO_W) - 1)

    def read_entry(self, bank, bank_set, way):
        """The stored 34-bit (at 512 sets) entry: payload {state, tag} low, check bits above."""
        return self._read_set(bank, bank_set) >> (way * self.entry_w) & ((1 << self.entry_w) - 1)

    def flip_entry(self, bank, bank_set, way, bits):
        """Flip bits of one tag entry: payload bits first (tag, then state), check bits above."""
        word = self._read_set(bank, bank_set)
        for bit in bits:
            word ^= 1 << (way * self.entry_w + bit)
        self._write_set(bank, bank_set, word)

    def flip_line_entry(self, addr, way, bits):
        bank, bank_set, _ = self.line_place(addr)
        self.flip_entry(bank, bank_set, way, bits)

    def judge_entry(self, bank, bank_set, way):
        entry = self.read_entry(bank, bank_set, way)
        payload_w = STATE_W + self.tag_bits
        return secded_judge(entry & ((1 << payload_w) - 1), entry >> payload_w, payload_w, TAG_CHECK_W)
