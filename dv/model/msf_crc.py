"""Uplink CRC-16."""

POLYNOMIAL = 0x1021
INITIAL = 0xFFFF


def _make_table():
    table = []
    for byte in range(256):
        value = byte << 8
        for _ in range(8):
            if value & 0x8000:
                value = (value << 1) ^ POLYNOMIAL
            else:
                value <<= 1
        table.append(value & 0xFFFF)
    return table


TABLE = _make_table()


def crc16(data, crc=INITIAL):
    """Return the CRC-16 of a byte string, most significant bit first."""
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ TABLE[(crc >> 8) ^ byte]
    return crc


def crc16_words(words, width):
    """Return the CRC-16 of link words of 16 or 32 bits, first word first."""
    size = width // 8
    data = b"".join(word.to_bytes(size, "big") for word in words)
    return crc16(data)
