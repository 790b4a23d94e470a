"""Trace of the I2C wire levels as a VCD file, and its decode by sigrok-cli's I2C decoder.

The recorder writes SCL and SDA as the targets see them (the pins) with a 1 ns timescale.
decode_transfers() runs sigrok-cli's `i2c` decoder on the trace and returns every transfer
as a list of segments (7-bit address, direction, address ACK, data bytes with their ACK).
"""

from __future__ import annotations

import re
import shutil
import subprocess
from pathlib import Path

from i2c_bus import now_ps

SIGROK_CLI = "sigrok-cli"
SIGROK_TIMEOUT_S = 300

_LINE = re.compile(r"^i2c-\d+:\s*(.+?)\s*$")
_VALUE = re.compile(r"^(Address read|Address write|Data read|Data write):\s*([0-9A-Fa-f]{2})$")


class I2cTraceRecorder:
    """Records the bus's wire levels into a VCD file from start() to close()."""

    CODES = {"scl": "!", "sda": '"'}

    def __init__(self, path, bus):
        self.path = Path(path)
        self.bus = bus
        self._file = None
        self.changes = 0

    def start(self):
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self._file = open(self.path, "w")
        self._file.write("$timescale 1 ns $end\n$scope module i2c $end\n")
        for name, code in self.CODES.items():
            self._file.write(f"$var wire 1 {code} {name} $end\n")
        self._file.write("$upscope $end\n$enddefinitions $end\n")
        scl, sda = self.bus.levels()
        self._file.write(f"#{now_ps() // 1000}\n{scl}!\n{sda}\"\n")
        self.bus.listen(self._changed)

    def _changed(self, line, level, time_ps):
        if self._file is None:
            return
        self._file.write(f"#{time_ps // 1000}\n{level}{self.CODES[line]}\n")
        self.changes += 1

    def close(self):
        if self._file is not None:
            self._file.write(f"#{now_ps() // 1000 + 5000}\n")
            self._file.close()
            self._file = None


def _run_sigrok(arguments):
    command = [SIGROK_CLI, *arguments]
    result = subprocess.run(
        command, capture_output=True, text=True, timeout=SIGROK_TIMEOUT_S, check=False
    )
    # sigrok-cli can exit with 0 while it reports a problem, so any message is one.
    if result.returncode != 0 or result.stderr.strip():
        raise RuntimeError(
            f"{' '.join(command)} exited with {result.returncode}: {result.stderr.strip()}"
        )
    return result.stdout


def decode_transfers(vcd_path):
    """Transfers decoded by sigrok-cli from a trace: a list of lists of segments, each
    {"address", "read", "address_ack", "bytes": [(value, acked)]}, plus "stopped"."""
    if shutil.which(SIGROK_CLI) is None:
        raise RuntimeError(f"{SIGROK_CLI} is not on PATH: the sigrok cross-check cannot run")
    vcd_path = Path(vcd_path)
    if not vcd_path.is_file():
        raise FileNotFoundError(f"trace {vcd_path} does not exist")
    shown = _run_sigrok(["-I", "vcd", "-i", str(vcd_path), "--show"])
    channels = set(re.findall(r"^- (\w+): logic$", shown, flags=re.MULTILINE))
    if {"scl", "sda"} - channels:
        raise RuntimeError(f"sigrok-cli finds no scl/sda channels in {vcd_path}: {channels}")
    stdout = _run_sigrok(
        ["-I", "vcd", "-i", str(vcd_path), "-P", "i2c:scl=scl:sda=sda", "-A", "i2c=addr-data"]
    )
    transfers = []
    current = None
    pending = None  # the last address or data byte, waiting for its ACK or NACK
    for raw in stdout.splitlines():
        if not raw.strip():
            continue
        match = _LINE.match(raw.strip())
        if match is None:
            raise RuntimeError(f"sigrok-cli output line not understood: {raw!r}")
        text = match.group(1)
        value_match = _VALUE.match(text)
        if text == "Start":
            current = {"segments": [], "stopped": False}
            transfers.append(current)
        elif text in ("Start repeat", "Repeat start"):
            if current is None:
                raise RuntimeError("sigrok-cli reports a repeated START outside a transfer")
        elif text in ("Write", "Read"):
            pass  # the R/W bit, also carried by the address annotation
        elif text == "Stop":
            if current is not None:
                current["stopped"] = True
            current = None
        elif text in ("ACK", "NACK"):
            if pending is None:
                raise RuntimeError(f"sigrok-cli reports {text} with no byte before it")
            kind, value = pending
            acked = text == "ACK"
            if kind == "address":
                current["segments"][-1]["address_ack"] = acked
            else:
                current["segments"][-1]["bytes"].append((value, acked))
            pending = None
        elif value_match is not None:
            if current is None:
                raise RuntimeError(f"sigrok-cli reports {text!r} outside a transfer")
            label, value = value_match.group(1), int(value_match.group(2), 16)
            if label.startswith("Address"):
                current["segments"].append(
                    {
                        "address": value,
                        "read": label == "Address read",
                        "address_ack": None,
                        "bytes": [],
                    }
                )
                pending = ("address", value)
            else:
                pending = ("data", value)
        else:
            raise RuntimeError(f"sigrok-cli annotation not understood: {text!r}")
    return transfers


def writes_of(transfers):
    """Register writes (register, value) of the write transfers: the first data byte after
    address + W sets the register, each later byte writes it and steps it by one."""
    writes = []
    for transfer in transfers:
        segments = transfer["segments"] if isinstance(transfer, dict) else transfer
        if len(segments) != 1 or segments[0]["read"] or not segments[0]["address_ack"]:
            continue
        data = segments[0]["bytes"]
        if not data or not data[0][1]:
            continue
        register = data[0][0]
        for value, acked in data[1:]:
            if not acked:
                break
            writes.append((segments[0]["address"], register, value))
            register = (register + 1) % 64
    return writes
