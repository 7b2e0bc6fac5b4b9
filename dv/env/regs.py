ID = 0x0000
BUILD = 0x0004
STATUS = 0x0008
EPOCH = 0x000C
CMD_DATA = 0x0010
CMD_LEVEL = 0x0014
CMD_CTRL = 0x0018
RSP_STATUS = 0x0020
RSP_DATA = (0x0024, 0x0028, 0x002C, 0x0030)
RSP_POP = 0x0034
IRQ_STATUS = 0x0040
IRQ_ENABLE = 0x0044
SCRUB_INTERVAL = 0x0048
SCRUB_INDEX = 0x004C
INFLIGHT = 0x0050
ECC_SBE = 0x01C0
ECC_DBE = 0x01C4
ECC_DBE_LOC = 0x01C8

ID_VALUE = 0x4C475301

STATUS_READY = 1 << 0
STATUS_CMD_OVF = 1 << 1
STATUS_COMMIT_ACTIVE = 1 << 2
STATUS_ENGINE_BUSY = 1 << 3

IRQ_ECC_DBE = 1 << 0
IRQ_CMD_OVF = 1 << 1

CMD_CTRL_DISCARD = 1 << 0

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

NUM_PORTS = 4
RX_REASONS = 8
TX_REASONS = 2
PERR_CODES = 7


def rx_drop(port, reason):
    return 0x0100 + 0x20 * port + 4 * reason


def perr(code):
    return 0x0180 + 4 * code


def tx_drop(port, reason):
    return 0x01A0 + 8 * port + 4 * reason


def build_value(params):
    log2 = {k: params[k].bit_length() - 1 for k in ("EXACT_DEPTH", "TCAM_ENTRIES", "SALU_DEPTH")}
    return (params["NUM_STAGES"] | log2["EXACT_DEPTH"] << 8 | log2["TCAM_ENTRIES"] << 16
            | log2["SALU_DEPTH"] << 24)


def register_table(params):
    """(name, offset, access, reset value) of every mapped register."""
    table = [
        ("ID", ID, "RO", ID_VALUE),
        ("BUILD", BUILD, "RO", build_value(params)),
        ("STATUS", STATUS, "STATUS", STATUS_READY),
        ("EPOCH", EPOCH, "RO", 0),
        ("CMD_DATA", CMD_DATA, "WO", None),
        ("CMD_LEVEL", CMD_LEVEL, "RO", 0),
        ("CMD_CTRL", CMD_CTRL, "WO", None),
        ("RSP_STATUS", RSP_STATUS, "RO", 0),
        ("RSP_DATA0", RSP_DATA[0], "RO", 0),
        ("RSP_DATA1", RSP_DATA[1], "RO", 0),
        ("RSP_DATA2", RSP_DATA[2], "RO", 0),
        ("RSP_DATA3", RSP_DATA[3], "RO", 0),
        ("RSP_POP", RSP_POP, "WO", None),
        ("IRQ_STATUS", IRQ_STATUS, "W1C", 0),
        ("IRQ_ENABLE", IRQ_ENABLE, "RW", 0),
        ("SCRUB_INTERVAL", SCRUB_INTERVAL, "RW", 0),
        ("SCRUB_INDEX", SCRUB_INDEX, "RO", 0),
        ("INFLIGHT", INFLIGHT, "RO", 0),
        ("ECC_SBE", ECC_SBE, "WC", 0),
        ("ECC_DBE", ECC_DBE, "WC", 0),
        ("ECC_DBE_LOC", ECC_DBE_LOC, "RO", 0),
    ]
    for p in range(NUM_PORTS):
        for r in range(RX_REASONS):
            table.append((f"RX_DROP[{p}][{r}]", rx_drop(p, r), "WC", 0))
        for r in range(TX_REASONS):
            table.append((f"TX_DROP[{p}][{r}]", tx_drop(p, r), "WC", 0))
    for c in range(PERR_CODES):
        table.append((f"PERR[{c}]", perr(c), "WC", 0))
    return sorted(table, key=lambda row: row[1])


def unmapped_offsets(params):
    mapped = {row[1] for row in register_table(params)}
    return [a for a in range(0, 0x0200, 4) if a not in mapped] + [0x0200, 0x1000, 0x8000, 0xFFFC]
