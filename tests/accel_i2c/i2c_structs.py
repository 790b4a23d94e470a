"""Bit layouts of the I2C bit engine's request and response (ivory_accel_i2c_pkg).

Typed in from the specification's tables (section 4.7) in the package's field order, most
significant first; the tests check the totals against the widths of the wrapper's ports.
"""

SENSOR_IDX_W = 3
DEV_ADDR_W = 7
MAX_BYTES = 6
MAX_ACK_BYTES = 2 + MAX_BYTES

ERR_NONE = 0
ERR_ADDR_NACK = 1
ERR_DATA_NACK = 2
ERR_BUS_STUCK = 3
ERR_NAMES = {0: "none", 1: "address NACK", 2: "data NACK", 3: "bus stuck"}

# spi_cmd_t of ivory_accel_pkg: read, addr[5:0], nbytes[2:0], wdata[5:0][7:0].
CMD_FIELDS = [("read", 1), ("addr", 6), ("nbytes", 3), ("wdata", 8 * MAX_BYTES)]
REQ_FIELDS = [("sensor", SENSOR_IDX_W), ("dev_addr", DEV_ADDR_W)] + CMD_FIELDS
RSP_FIELDS = [
    ("sensor", SENSOR_IDX_W),
    ("read", 1),
    ("rdata", 8 * MAX_BYTES),
    ("ack", MAX_ACK_BYTES),
    ("err", 2),
]
REQ_WIDTH = sum(width for _, width in REQ_FIELDS)
RSP_WIDTH = sum(width for _, width in RSP_FIELDS)


def _bytes_to_int(values):
    # Packed array [MaxBurstBytes-1:0][7:0]: byte 0 is the least significant.
    result = 0
    for index, value in enumerate(values):
        result |= (value & 0xFF) << (8 * index)
    return result


def pack_request(sensor, dev_addr, read, addr, nbytes, wdata=()):
    fields = {
        "sensor": sensor,
        "dev_addr": dev_addr,
        "read": int(read),
        "addr": addr,
        "nbytes": nbytes,
        "wdata": _bytes_to_int(list(wdata) + [0] * (MAX_BYTES - len(wdata))),
    }
    result = 0
    for name, width in REQ_FIELDS:
        value = fields[name]
        if not 0 <= value < (1 << width):
            raise ValueError(f"request field {name} = {value} does not fit in {width} bits")
        result = (result << width) | value
    return result


def unpack_response(value):
    value = int(value)
    result = {}
    shift = RSP_WIDTH
    for name, width in RSP_FIELDS:
        shift -= width
        result[name] = (value >> shift) & ((1 << width) - 1)
    packed = result["rdata"]
    result["rdata"] = [(packed >> (8 * index)) & 0xFF for index in range(MAX_BYTES)]
    return result
