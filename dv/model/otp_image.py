# =============================================================================
# otp_image.py : SECDED code and OTP image of a run
# =============================================================================
"""OTP image writer and reader.

File format of otp.hex, one word per line:

    ADDR_HEX CODEWORD_HEX

ADDR_HEX is the 16-bit word address (4 digits) and CODEWORD_HEX the 39-bit
codeword (10 digits), data in bits 31:0 and check bits in bits 38:32. Lines
starting with '#' are comments. Addresses that the file does not list read
as the all-zero codeword, which is also what an unprogrammed OTP returns.
The image starts at base address 0x0100 unless the case sets otp_base.
A case with MBIST content adds the seven MBIST descriptor words at base - 64
and the repair records at base - 32, two words a memory, modulo 2^16.
"""

from dataclasses import dataclass, field

from nsn_model import CKPT_ENTRIES, Config, DESC_MARKER, MASK32

DATA_W     = 32
CHECK_W    = 7
CW_MASK    = (1 << (DATA_W + CHECK_W)) - 1
DEFAULT_BASE = 0x0100

OFS_MARKER = 0
OFS_SEED   = 16
OFS_FINAL  = 18
OFS_STREAM = 20
DESC_END   = 17   # words 0 to 17 end the run at once on an error

# MBIST descriptor and repair records, below the image base
MB_DESC_OFS   = -64
MB_DESC_WORDS = 7
REP_REC_OFS   = -32

# =============================================================================
# Hsiao (39, 32)
# =============================================================================

WEIGHT3 = [v for v in range(1 << CHECK_W) if bin(v).count("1") == 3]
COLUMNS = WEIGHT3[:DATA_W]
COLUMN_BIT = {col: bit for bit, col in enumerate(COLUMNS)}


def check_bits(data):
    check = 0
    for bit in range(DATA_W):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def encode(data):
    data &= MASK32
    return (check_bits(data) << DATA_W) | data


def decode(codeword):
    """Returns (data, status) with status 'ok', 'sec' or 'ded'."""
    data = codeword & MASK32
    syndrome = ((codeword >> DATA_W) & ((1 << CHECK_W) - 1)) ^ check_bits(data)
    if syndrome == 0:
        return data, "ok"
    if syndrome in COLUMN_BIT:
        return data ^ (1 << COLUMN_BIT[syndrome]), "sec"
    if bin(syndrome).count("1") == 1:
        return data, "sec"
    return data, "ded"


# =============================================================================
# Image layout
# =============================================================================

@dataclass
class ImageContent:
    cfg:     Config
    seed:    int
    final:   int
    goldens: list                                 # checkpoint goldens
    reseeds: list = field(default_factory=list)   # (pattern, seed)
    masks:   list = field(default_factory=list)   # (pattern, mask)


def data_words(content):
    cfg = content.cfg
    words = [DESC_MARKER] + cfg.to_words()
    words += [content.seed & MASK32, (content.seed >> 32) & MASK32]
    words += [content.final & MASK32, (content.final >> 32) & MASK32]
    for golden in content.goldens:
        words += [golden & MASK32, (golden >> 32) & MASK32]
    for pattern, seed in content.reseeds:
        words += [pattern & 0xFFFFF, seed & MASK32, (seed >> 32) & MASK32]
    for pattern, mask in content.masks:
        words.append(pattern & 0xFFFFF)
        words += [(mask >> (32 * n)) & MASK32 for n in range(4)]
    return words


def stream_offsets(cfg):
    K = cfg.num_ckpts
    reseed = OFS_STREAM + 2 * K
    mask = reseed + 3 * cfg.reseed_count
    end = mask + 5 * cfg.mask_count
    return reseed, mask, end


def word_offset(name, cfg):
    """Offset of a named image word, or an integer offset as is."""
    if isinstance(name, int):
        return name
    text = str(name).strip()
    if text.lstrip("-").isdigit() or text.lower().startswith("0x"):
        return int(text, 0)
    fixed = {"marker": 0, "seed_lo": 16, "seed_hi": 17,
             "final_lo": 18, "final_hi": 19}
    if text in fixed:
        return fixed[text]
    if text.startswith("mb_desc"):
        n = int(text[7:])
        if not 0 <= n < MB_DESC_WORDS:
            raise ValueError(f"no MBIST descriptor word {n}")
        return MB_DESC_OFS + n
    if text.startswith("rep") and not text.startswith("reseed"):
        head, _, part = text.partition("_")
        return REP_REC_OFS + 2 * int(head[3:]) + {"lo": 0, "hi": 1}[part]
    reseed_base, mask_base, _ = stream_offsets(cfg)
    if text.startswith("desc"):
        n = int(text[4:])
        if not 1 <= n <= 15:
            raise ValueError(f"no descriptor word {n}")
        return n
    head, _, part = text.partition("_")
    if head.startswith("ckpt"):
        j = int(head[4:])
        return OFS_STREAM + 2 * j + {"lo": 0, "hi": 1}[part]
    if head.startswith("reseed"):
        r = int(head[6:])
        return reseed_base + 3 * r + {"pat": 0, "lo": 1, "hi": 2}[part]
    if head.startswith("mask"):
        m = int(head[4:])
        parts = {"pat": 0, "w0": 1, "w1": 2, "w2": 3, "w3": 4}
        return mask_base + 5 * m + parts[part]
    raise ValueError(f"unknown image word {name}")


# =============================================================================
# Files
# =============================================================================

def encode_image(words):
    return [encode(w) for w in words]


def inject(codewords, offset, bits):
    for bit in bits:
        if not 0 <= bit < DATA_W + CHECK_W:
            raise ValueError(f"codeword bit {bit} out of range")
        codewords[offset] ^= 1 << bit


def write_hex(path, codewords, base=DEFAULT_BASE, header=(), below=None):
    """below maps negative offsets (MBIST words) to their codewords."""
    with open(path, "w") as f:
        for line in header:
            f.write(f"# {line}\n")
        for offset, codeword in sorted((below or {}).items()):
            f.write(f"{(base + offset) & 0xFFFF:04x} {codeword & CW_MASK:010x}\n")
        for offset, codeword in enumerate(codewords):
            f.write(f"{(base + offset) & 0xFFFF:04x} {codeword & CW_MASK:010x}\n")


def read_hex(path):
    image = {}
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            addr, codeword = line.split()
            image[int(addr, 16)] = int(codeword, 16)
    return image


def unprogrammed(length=OFS_STREAM):
    return [0] * length


# =============================================================================
# Reading the image as the key-on manager does
# =============================================================================

@dataclass
class Reading:
    """Outcome of an OTP run for a given set of model signatures."""
    verdict:     str = "fail"
    reason:      str = "NONE"
    first_fail:  object = None
    ckpt_count:  int = 0
    pat_done:    int = 0
    misr:        int = 0
    ckpt_buf:    dict = field(default_factory=dict)
    sec_count:   int = 0
    sec_addr:    object = None
    ded_addr:    object = None
    cfg:         object = None
    seed:        object = None
    reseeds:     list = field(default_factory=list)
    masks:       list = field(default_factory=list)
    unchecked:   list = field(default_factory=list)
    notes:       list = field(default_factory=list)
    mb_words:    list = field(default_factory=list)


def read_word(image, base, offset):
    return decode(image.get((base + offset) & 0xFFFF, 0))


def read_records(image, base, count):
    """Repair records as a load reads them: (data, [(address, status)])."""
    records = []
    for k in range(count):
        halves = [read_word(image, base, REP_REC_OFS + 2 * k + n) for n in range(2)]
        addresses = [word_address(base, REP_REC_OFS + 2 * k + n) for n in range(2)]
        data = halves[0][0] | (halves[1][0] << 32)
        records.append((data, [(a, s) for a, (_, s) in zip(addresses, halves)]))
    return records


def word_address(base, offset):
    """Address of an image word; words below the base wrap modulo 2^16."""
    return base + offset if offset >= 0 else (base + offset) & 0xFFFF


def descriptor_order(mbist):
    """Offsets of the descriptor reads in fetch order."""
    order = list(range(16))
    if mbist:
        order += [MB_DESC_OFS + n for n in range(MB_DESC_WORDS)]
    return order + [OFS_SEED, OFS_SEED + 1]


def evaluate(image, base, signatures=None, mbist=False):
    """Expected outcome of an OTP run on this image.

    signatures(cfg, seed, reseeds, masks) returns (checkpoints, final) for
    the decoded run; it is called only when the run reaches the sequencer.
    With mbist set, the seven MBIST descriptor words are read after
    descriptor word 15 and their data is returned in Reading.mb_words.
    """
    out = Reading()
    order = descriptor_order(mbist)
    desc = {n: read_word(image, base, n) for n in order}
    errors = [(n, desc[n][1]) for n in order if desc[n][1] != "ok"]
    first_ded = next((n for n, s in errors if s == "ded"), None)
    words = [desc[n][0] for n in range(DESC_END + 1)]
    if mbist:
        out.mb_words = [desc[MB_DESC_OFS + n][0] for n in range(MB_DESC_WORDS)]

    # -------------------------------------------------------------------------
    # Descriptor and initial seed
    # -------------------------------------------------------------------------
    cfg = Config.from_words(words[1:16])
    out.cfg = cfg
    valid = words[0] == DESC_MARKER and cfg.pat_count and cfg.shift_len
    # the initial seed counts as a descriptor word here
    desc_ded = first_ded is not None
    if desc_ded or not valid:
        out.reason = "DESC_DED" if desc_ded else "DESC_INVALID"
        out.ded_addr = None if first_ded is None else word_address(base, first_ded)
        # words after a double-bit error may or may not be read
        limit = order.index(first_ded) if first_ded is not None else len(order) - 1
        secs = [n for n, s in errors if s == "sec"]
        read = [n for n in secs if order.index(n) <= limit]
        out.sec_count = len(read)
        out.sec_addr = word_address(base, read[-1]) if read else None
        if len(read) < len(secs):
            out.unchecked += ["sec_count", "sec_addr"]
        out.unchecked.append("ckpt_buf")
        out.notes.append("run ends before the token request")
        return out
    out.seed = words[16] | (words[17] << 32)

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------
    K = cfg.num_ckpts
    reseed_base, mask_base, end = stream_offsets(cfg)
    stream = {n: read_word(image, base, n) for n in range(DESC_END + 1, end)}
    stream_errors = [(n, s) for n, (_, s) in sorted(stream.items()) if s != "ok"]

    def value64(n):
        return stream[n][0] | (stream[n + 1][0] << 32)

    final_golden = value64(OFS_FINAL)
    goldens = [value64(OFS_STREAM + 2 * j) for j in range(K)]
    out.reseeds = [(stream[reseed_base + 3 * r][0] & 0xFFFFF,
                    value64(reseed_base + 3 * r + 1))
                   for r in range(cfg.reseed_count)]
    out.masks = [(stream[mask_base + 5 * m][0] & 0xFFFFF,
                  sum(stream[mask_base + 5 * m + 1 + n][0] << (32 * n)
                      for n in range(4)))
                 for m in range(cfg.mask_count)]

    stream_ded = [n for n, s in stream_errors if s == "ded"]
    secs = [n for n, s in errors + stream_errors if s == "sec"]
    out.sec_count = len(secs)
    if secs:
        out.sec_addr = word_address(base, secs[-1])
        stream_secs = [n for n in secs if n > DESC_END]
        if len(stream_secs) > 1:
            # the streams share the port in an order the reader chooses
            out.unchecked.append("sec_addr")
    if stream_ded:
        out.ded_addr = base + stream_ded[0]
        if len(stream_ded) > 1:
            out.unchecked.append("ded_addr")

    # -------------------------------------------------------------------------
    # Signatures and compares
    # -------------------------------------------------------------------------
    record_ded = any(n >= reseed_base for n in stream_ded)
    if record_ded:
        out.reason = "STREAM_DED"
        out.unchecked += ["first_fail", "ckpt_count", "pat_done", "misr",
                          "ckpt_buf"]
        out.notes.append("a seed or mask record is lost, signatures undefined")
        return out

    checkpoints, final = signatures(cfg, out.seed, out.reseeds, out.masks)
    ded_golden = set()
    for n in stream_ded:
        ded_golden.add("final" if n in (OFS_FINAL, OFS_FINAL + 1)
                       else (n - OFS_STREAM) // 2)

    failing = []
    stop = None
    for j, signature in enumerate(checkpoints):
        if j in ded_golden or signature != goldens[j]:
            failing.append(j)
            if cfg.early_stop and stop is None:
                stop = j
    final_fail = "final" in ded_golden or final != final_golden

    if stop is not None:
        taken = stop + 1
        out.misr = checkpoints[stop]
        out.unchecked.append("pat_done")
        out.notes.append(f"early stop at checkpoint {stop}")
    else:
        taken = K
        out.misr = final
        out.pat_done = cfg.pat_count
    out.ckpt_count = taken
    for j in range(taken):
        out.ckpt_buf[j % CKPT_ENTRIES] = checkpoints[j]

    if stop is not None:
        out.first_fail = stop
    elif failing:
        out.first_fail = failing[0]
    elif final_fail:
        out.first_fail = K

    if stream_ded:
        out.reason = "STREAM_DED"
        if failing and any(j not in ded_golden for j in failing):
            out.unchecked.append("reason")
        # whether the sequencer runs on after the error is not specified
        out.unchecked += ["first_fail", "ckpt_count", "pat_done", "misr",
                          "ckpt_buf"]
        if any(j in ded_golden for j in failing) or "final" in ded_golden:
            out.notes.append("compare against a golden with a double-bit "
                             "error is not defined")
    elif failing:
        out.reason = "CKPT_FAIL"
    elif final_fail:
        out.reason = "FINAL_FAIL"
    else:
        out.reason = "NONE"
        out.verdict = "pass"
    if stop is not None and any(n > DESC_END for n in secs):
        out.unchecked += ["sec_count", "sec_addr"]
    return out
