def hamming_bits(data_width):
    r = 1
    while (1 << r) < data_width + r + 1:
        r += 1
    return r


def check_width(data_width):
    return hamming_bits(data_width) + 1


def _positions(data_width):
    positions = []
    candidate = 3
    while len(positions) < data_width:
        if candidate & (candidate - 1):
            positions.append(candidate)
        candidate += 1
    return positions


_POSITION_CACHE = {}


def _data_positions(data_width):
    if data_width not in _POSITION_CACHE:
        _POSITION_CACHE[data_width] = _positions(data_width)
    return _POSITION_CACHE[data_width]


def check_bits(data, data_width):
    if data < 0 or data >> data_width:
        raise ValueError(f"data does not fit in {data_width} bits")
    r = hamming_bits(data_width)
    positions = _data_positions(data_width)
    check = 0
    parity = 0
    for i, position in enumerate(positions):
        if (data >> i) & 1:
            check ^= position & ((1 << r) - 1)
            parity ^= 1
    overall = parity ^ (bin(check).count("1") & 1)
    return check | (overall << r)


def encode(data, data_width):
    """Codeword {check, data}."""
    return (check_bits(data, data_width) << data_width) | data


def syndrome(codeword, data_width):
    """Hamming syndrome and overall parity of a codeword {check, data}."""
    r = hamming_bits(data_width)
    data = codeword & ((1 << data_width) - 1)
    check = codeword >> data_width
    expected = check_bits(data, data_width)
    hamming = (check ^ expected) & ((1 << r) - 1)
    parity = bin(codeword & ((1 << (data_width + r + 1)) - 1)).count("1") & 1
    return hamming, parity


def decode(codeword, data_width):
    """Return (data, status) with status 'ok', 'corrected' or 'uncorrectable'."""
    r = hamming_bits(data_width)
    positions = _data_positions(data_width)
    hamming, parity = syndrome(codeword, data_width)
    data = codeword & ((1 << data_width) - 1)
    if hamming == 0 and parity == 0:
        return data, "ok"
    if parity == 0:
        return data, "uncorrectable"
    if hamming == 0:
        return data, "corrected"
    if hamming & (hamming - 1) == 0 and hamming.bit_length() <= r:
        return data, "corrected"
    if hamming in positions:
        return data ^ (1 << positions.index(hamming)), "corrected"
    return data, "uncorrectable"
