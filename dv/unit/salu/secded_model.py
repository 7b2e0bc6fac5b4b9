"""Extended Hamming code of the common SECDED cells, written from its definition."""


def check_bits(width):
    r = 1
    while (1 << r) < width + r + 1:
        r += 1
    return r + 1


def _positions(width):
    """Hamming position of every data bit: the positions from 3 up that are not powers of two."""
    out = []
    pos = 3
    while len(out) < width:
        if pos & (pos - 1):
            out.append(pos)
        pos += 1
    return out


_CACHE = {}


def _masks(width):
    if width not in _CACHE:
        ham = check_bits(width) - 1
        pos = _positions(width)
        _CACHE[width] = [sum(1 << i for i in range(width) if pos[i] >> j & 1) for j in range(ham)]
    return _CACHE[width]


def parity(x):
    return bin(x).count("1") & 1


def encode(data, width):
    """Code word with the data in the low bits, Hamming bits above, overall parity on top."""
    ham = 0
    for j, mask in enumerate(_masks(width)):
        ham |= parity(data & mask) << j
    body = data | ham << width
    return body | parity(body) << (width + check_bits(width) - 1)


def code_width(width):
    return width + check_bits(width)
