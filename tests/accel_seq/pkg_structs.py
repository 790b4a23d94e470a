"""Bit layouts of the packed structs in ivory_accel_pkg, for driving and reading struct ports.

Fields are listed most significant first, as in the package. A field is (name, width) or
(name, struct_name) or (name, struct_name, count) for a packed array whose element 0 is the
least significant. Widths are typed in from the package; tests check them against the
compiled design where a port exposes the total width.
"""

SENSOR_IDX_W = 3
TIME_W = 32
MAX_BURST_BYTES = 6
INIT_ENTRIES = 8
POLL_PERIOD_W = 24
ATTEMPT_W = 3

FLAG_DROP = 0
FLAG_SUSPECT = 1
FLAG_POLLED = 2
FLAG_OVERRUN = 3
FLAG_FIRST = 4

CLASS_MAINT = 0
CLASS_DATA = 1

STATE_DISABLED = 0
STATE_INIT = 1
STATE_RUN = 2
STATE_POLL = 3
STATE_FAILED = 4

LAYOUTS = {
    "byte": [("value", 8)],
    "spi_cmd_t": [
        ("read", 1),
        ("addr", 6),
        ("nbytes", 3),
        ("wdata", "byte", MAX_BURST_BYTES),
    ],
    "spi_req_t": [("sensor", SENSOR_IDX_W), ("cmd", "spi_cmd_t")],
    "spi_rsp_t": [
        ("sensor", SENSOR_IDX_W),
        ("read", 1),
        ("rdata", "byte", MAX_BURST_BYTES),
    ],
    "frame_meta_t": [
        ("timestamp", TIME_W),
        ("flags", 8),
        ("seq", 8),
        ("format", 8),
    ],
    "sensor_req_t": [("cls", 1), ("cmd", "spi_cmd_t"), ("meta", "frame_meta_t")],
    "frame_req_t": [
        ("sensor", SENSOR_IDX_W),
        ("meta", "frame_meta_t"),
        ("rdata", "byte", MAX_BURST_BYTES),
    ],
    "sample_beat_t": [
        ("reserved_hi", 16),
        ("z", 16),
        ("y", 16),
        ("x", 16),
        ("format", 8),
        ("seq", 8),
        ("flags", 8),
        ("reserved_lo", 5),
        ("sensor", SENSOR_IDX_W),
        ("timestamp", TIME_W),
    ],
    "init_entry_t": [("enable", 1), ("addr", 6), ("data", 8), ("mask", 8)],
    "sensor_cfg_t": [
        ("enable", 1),
        ("force_poll", 1),
        ("poll_period", POLL_PERIOD_W),
        ("init_table", "init_entry_t", INIT_ENTRIES),
    ],
    "sensor_status_t": [("state", 3), ("attempts", ATTEMPT_W), ("format", 8)],
    "sensor_event_t": [
        ("sample", 1),
        ("stale", 1),
        ("stuck", 1),
        ("failed", 1),
        ("init_done", 1),
    ],
}


def _field_width(field):
    if isinstance(field[1], int):
        return field[1]
    count = field[2] if len(field) > 2 else 1
    return width(field[1]) * count


def width(struct_name):
    """Total bit width of a struct."""
    return sum(_field_width(field) for field in LAYOUTS[struct_name])


def _pack_value(kind, value):
    if isinstance(kind, int):
        if value < 0 or value >= (1 << kind):
            raise ValueError(f"value {value} does not fit in {kind} bits")
        return value
    if kind == "byte":
        return _pack_value(8, value)
    return pack(kind, **value)


def pack(struct_name, **fields):
    """Pack keyword fields (missing ones are zero) into an integer."""
    unknown = set(fields) - {field[0] for field in LAYOUTS[struct_name]}
    if unknown:
        raise KeyError(f"{struct_name} has no field(s) {sorted(unknown)}")
    result = 0
    for field in LAYOUTS[struct_name]:
        name, kind = field[0], field[1]
        field_w = _field_width(field)
        value = fields.get(name)
        if value is None:
            packed = 0
        elif len(field) > 2:
            element_w = width(kind) if isinstance(kind, str) else kind
            packed = 0
            for index, element in enumerate(value):
                packed |= _pack_value(kind, element) << (index * element_w)
        else:
            packed = _pack_value(kind, value)
        result = (result << field_w) | packed
    return result


def _unpack_value(kind, value):
    if isinstance(kind, int) or kind == "byte":
        return value
    return unpack(kind, value)


def unpack(struct_name, value):
    """Unpack an integer into a dict of fields (arrays as lists, element 0 first)."""
    value = int(value)
    result = {}
    shift = width(struct_name)
    for field in LAYOUTS[struct_name]:
        name, kind = field[0], field[1]
        field_w = _field_width(field)
        shift -= field_w
        raw = (value >> shift) & ((1 << field_w) - 1)
        if len(field) > 2:
            element_w = width(kind) if isinstance(kind, str) else kind
            result[name] = [
                _unpack_value(kind, (raw >> (index * element_w)) & ((1 << element_w) - 1))
                for index in range(field[2])
            ]
        else:
            result[name] = _unpack_value(kind, raw)
    return result


def pack_array(struct_name, elements):
    """Pack a list of field dicts as a packed array, element 0 least significant."""
    element_w = width(struct_name)
    result = 0
    for index, element in enumerate(elements):
        result |= pack(struct_name, **element) << (index * element_w)
    return result


def unpack_array(struct_name, value, count):
    """Unpack a packed array of count structs, element 0 least significant."""
    element_w = width(struct_name)
    mask = (1 << element_w) - 1
    return [unpack(struct_name, (int(value) >> (index * element_w)) & mask) for index in range(count)]
