"""SPI trace of the shared bus as a VCD file, and its decode by sigrok-cli's SPI decoder.

The recorder writes SCLK, every nCS and the master's SDIO value and enable as 1-bit
signals with a 1 ns timescale. decode_writes() runs sigrok-cli in SPI mode 3 (CPOL 1,
CPHA 1, MSB first, nCS active low) on one sensor's nCS and turns the MOSI bytes of each
nCS-low frame into register writes.
"""

from __future__ import annotations

import re
import shutil
import subprocess
from pathlib import Path

from cocotb.simtime import get_sim_time

from plant import read_bit, watch_signals

SIGROK_CLI = "sigrok-cli"
SIGROK_TIMEOUT_S = 120
REG_COUNT = 64

# One annotation line of the mosi-transfer row: "spi-1: 31 4F".
_TRANSFER_LINE = re.compile(r"^spi-\d+:\s*((?:[0-9A-Fa-f]{2}\s*)*)$")


def _channel_names(num_sensors):
    return ["sclk", "sdio", "sdio_oe"] + [f"ncs{s}" for s in range(num_sensors)]


class SpiTraceRecorder:
    """Records sclk, ncs (one sensor or all), sdio master value+enable to a VCD file."""

    def __init__(self, path, sclk, ncs, num_sensors, sdio_o, sdio_oe):
        self.path = Path(path)
        self.sclk = sclk
        self.ncs = ncs
        self.num_sensors = num_sensors
        self.sdio_o = sdio_o
        self.sdio_oe = sdio_oe
        self.names = _channel_names(num_sensors)
        # VCD identifiers: printable characters from '!' on.
        self.codes = {name: chr(ord("!") + i) for i, name in enumerate(self.names)}
        self._file = None
        self._last = {}
        self._tasks = []
        self.changes = 0

    def _values(self):
        ncs_value = self.ncs.value
        ncs = int(ncs_value) if ncs_value.is_resolvable else None
        values = {
            "sclk": read_bit(self.sclk),
            "sdio": read_bit(self.sdio_o),
            "sdio_oe": read_bit(self.sdio_oe),
        }
        for s in range(self.num_sensors):
            values[f"ncs{s}"] = None if ncs is None else (ncs >> s) & 1
        return values

    def _emit(self, time_ns, values, force=False):
        lines = []
        for name in self.names:
            value = values[name]
            if force or value != self._last.get(name):
                lines.append(f"{'x' if value is None else value}{self.codes[name]}")
        if lines:
            self._file.write(f"#{int(round(time_ns))}\n" + "\n".join(lines) + "\n")
            self.changes += 1
        self._last = dict(values)

    def start(self):
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self._file = open(self.path, "w")
        self._file.write("$timescale 1 ns $end\n$scope module spi $end\n")
        for name in self.names:
            self._file.write(f"$var wire 1 {self.codes[name]} {name} $end\n")
        self._file.write("$upscope $end\n$enddefinitions $end\n")
        self._emit(get_sim_time("ns"), self._values(), force=True)
        self._tasks = watch_signals(
            [self.sclk, self.ncs, self.sdio_o, self.sdio_oe], self._changed
        )

    def _changed(self):
        if self._file is not None:
            self._emit(get_sim_time("ns"), self._values())

    def close(self):
        for task in self._tasks:
            task.cancel()
        self._tasks = []
        if self._file is not None:
            # A closing timestamp so the decoder sees the last frame end.
            self._file.write(f"#{int(round(get_sim_time('ns'))) + 1000}\n")
            self._file.close()
            self._file = None


def _run_sigrok(arguments):
    command = [SIGROK_CLI, *arguments]
    result = subprocess.run(
        command, capture_output=True, text=True, timeout=SIGROK_TIMEOUT_S, check=False
    )
    # sigrok-cli exits with 0 also when it reports a problem, so any message is one.
    if result.returncode != 0 or result.stderr.strip():
        raise RuntimeError(
            f"{' '.join(command)} exited with {result.returncode}: {result.stderr.strip()}"
        )
    return result.stdout


def decode_frames(vcd_path, sensor):
    """MOSI bytes of every nCS-low frame of one sensor, as decoded by sigrok-cli."""
    if shutil.which(SIGROK_CLI) is None:
        raise RuntimeError(f"{SIGROK_CLI} is not on PATH: the sigrok cross-check cannot run")
    vcd_path = Path(vcd_path)
    if not vcd_path.is_file():
        raise FileNotFoundError(f"trace {vcd_path} does not exist")
    # An unreadable trace gives no channel and no message: check that sigrok-cli sees it.
    shown = _run_sigrok(["-I", "vcd", "-i", str(vcd_path), "--show"])
    channels = set(re.findall(r"^- (\w+): logic$", shown, flags=re.MULTILINE))
    missing = {"sclk", "sdio", f"ncs{sensor}"} - channels
    if missing:
        raise RuntimeError(f"sigrok-cli finds no channel {sorted(missing)} in {vcd_path}")
    decoder = f"spi:clk=sclk:mosi=sdio:cs=ncs{sensor}:cpol=1:cpha=1:bitorder=msb-first:wordsize=8"
    stdout = _run_sigrok(
        ["-I", "vcd", "-i", str(vcd_path), "-P", decoder, "-A", "spi=mosi-transfer"]
    )
    frames = []
    for line in stdout.splitlines():
        if not line.strip():
            continue
        match = _TRANSFER_LINE.match(line.strip())
        if match is None:
            raise RuntimeError(f"sigrok-cli output line not understood: {line!r}")
        frames.append([int(token, 16) for token in match.group(1).split()])
    return frames


def decode_writes(vcd_path, sensor):
    """Register writes (addr, value) decoded from one sensor's write frames.

    A frame whose command byte has R/W = 0 writes its data bytes from the command's address
    on, one register further per byte under MB. Read frames, and frames cut before a
    complete data byte, give no write. Raises if
    sigrok-cli is missing or its output cannot be parsed.
    """
    writes = []
    for frame in decode_frames(vcd_path, sensor):
        if not frame:
            continue
        command = frame[0]
        if command & 0x80:
            continue
        multi_byte = bool(command & 0x40)
        addr = command & 0x3F
        for value in frame[1:]:
            writes.append((addr, value))
            if multi_byte:
                addr = (addr + 1) % REG_COUNT
    return writes
