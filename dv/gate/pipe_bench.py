#!/usr/bin/env python3
"""Run one test of the quick top-level set on the netlist, through the pipes of the gate bench."""

import argparse
import logging
import os
import select
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv" / "top"), str(ROOT / "dv" / "lib"), str(ROOT / "dv")]

import bench  # noqa: E402
import env  # noqa: E402
import regs  # noqa: E402
import steps  # noqa: E402
import test_top  # noqa: E402
from env import LaneItem, Scoreboard  # noqa: E402
from trig import decode_nav, decode_trigger  # noqa: E402

BEAT_BYTES = 16
LANES = 4


class BenchError(AssertionError):
    pass


class Link:
    """Command and result pipes to the simulator, with the cycle count of the bench."""

    def __init__(self, folder, command, wall_s):
        self.folder = folder
        self.cycle = 0
        self.board = None
        self.deadline = time.time() + wall_s
        self.pending = b""
        self.starts = {}
        for name in ("commands", "results"):
            path = folder / name
            if path.exists():
                path.unlink()
            os.mkfifo(path)

        # Hold both ends of each pipe, so that neither open blocks and a dead simulator cannot hang a write
        self.commands = os.open(folder / "commands", os.O_RDWR)
        self.results = os.open(folder / "results", os.O_RDWR)
        self.log = (folder / "sim.log").open("w")
        self.process = subprocess.Popen(command, cwd=folder, stdout=self.log, stderr=subprocess.STDOUT)

    def close(self):
        if self.process.poll() is None:
            self.process.kill()
            self.process.wait()
        os.close(self.commands)
        os.close(self.results)
        self.log.close()

    def send(self, text):
        os.write(self.commands, text.encode())

    def _line(self):
        while b"\n" not in self.pending:
            if time.time() > self.deadline:
                raise BenchError("wall-clock limit reached")
            ready, _, _ = select.select([self.results], [], [], 5.0)
            if ready:
                self.pending += os.read(self.results, 65536)
            elif self.process.poll() is not None:
                raise BenchError(f"simulator ended with exit code {self.process.returncode}, see sim.log")
        line, self.pending = self.pending.split(b"\n", 1)
        return line.decode().split()

    def reply(self, kind):
        """Reads results up to the reply of the given kind, passing output beats to the scoreboard."""
        while True:
            words = self._line()
            tag = words[0]
            if tag == "T":
                self.board.message(decode_trigger(int(words[2], 16), int(words[1])))
            elif tag == "N":
                self.board.nav(decode_nav(int(words[2], 16), int(words[1])))
            elif tag == "U":
                raise BenchError(f"control output unknown at cycle {words[1]}: {words[2]}")
            elif tag == "Q":
                raise BenchError(f"bench gave up at cycle {words[1]}: {' '.join(words[2:])}")
            elif tag == "S":
                self.starts[int(words[1])] = int(words[2])
            elif tag == kind:
                return words
            else:
                raise BenchError(f"unexpected result {' '.join(words)}")

    def run(self, cycles):
        self.send(f"C {cycles}\n")
        self.cycle = int(self.reply("D")[1])

    def write(self, address, data, strobe=0xF):
        self.send(f"W {address:x} {data:x} {strobe:x}\n")
        words = self.reply("W")
        self.cycle = int(words[1])
        if not words[2].isdigit():
            raise BenchError(f"write of {address:#06x} answered {words[2]} at cycle {words[1]}")
        return int(words[2])

    def read(self, address):
        self.send(f"R {address:x}\n")
        words = self.reply("R")
        self.cycle = int(words[1])
        if any(c in "xXzZ" for c in words[2]) or not words[3].isdigit():
            raise BenchError(f"read of {address:#06x} returned {words[2]} at cycle {words[1]}")
        return int(words[2], 16), int(words[3])

    def send_frames(self, frames):
        """Sends one frame on each named lane at once; returns the cycle each lane started in."""
        text = [f"F {len(frames)}"]
        for lane, data, mac_error in frames:
            beats = [data[offset:offset + BEAT_BYTES] for offset in range(0, len(data), BEAT_BYTES)]
            text.append(f"{lane} {len(beats)}")
            for index, beat in enumerate(beats):
                last = index == len(beats) - 1
                keep = (1 << len(beat)) - 1
                user = int(mac_error) if last else 0
                text.append(f"{int.from_bytes(beat, 'little'):x} {keep:x} {int(last)} {user}")
        self.starts = {}
        self.send("\n".join(text) + "\n")
        self.cycle = int(self.reply("D")[1])
        return self.starts

    def reset(self, cycles):
        self.send(f"X {cycles}\n")
        control = self.reply("X")[2]
        self.cycle = int(self.reply("D")[1])
        return control

    def finish(self):
        self.send("E\n")
        self.reply("E")
        code = self.process.wait(timeout=60)
        if code != 0:
            raise BenchError(f"simulator exit code {code}, see sim.log")


class PipeAxil:
    """Stands for the AXI4-Lite master of the cocotb environment."""

    class Response:
        def __init__(self, resp, data=b""):
            self.resp = resp
            self.data = data

    def __init__(self, link):
        self.link = link

    async def write(self, address, data):
        lane = address % 4
        if lane + len(data) > 4:
            raise BenchError(f"write of {len(data)} bytes at {address:#06x} crosses a word")
        value = int.from_bytes(data, "little") << (8 * lane)
        strobe = ((1 << len(data)) - 1) << lane
        return self.Response(self.link.write(address - lane, value, strobe))

    async def read(self, address, length):
        value, resp = self.link.read(address)
        return self.Response(resp, value.to_bytes(4, "little"))


class PipeBoard:
    """The scoreboard of the cocotb environment, fed from the result pipe."""

    start = Scoreboard.start
    frame = Scoreboard.frame
    message = Scoreboard.message
    nav = Scoreboard.nav
    error = Scoreboard.error

    def __init__(self, logger):
        self.logger = logger
        self.model = None
        self.checker = None
        self.messages = []
        self.nav_messages = []
        self.errors = []
        self.watchdog = None


class PipeLaneItem(LaneItem):
    # Take the start cycle from the bench, in place of the property that reads the cocotb frame time
    start_cycle = None


class Progress:
    def progress(self):
        pass


class PipeDut:
    """Stands for the design handle, whose clock the patched waits take and ignore."""

    clk = None


class PipeEnv:
    def __init__(self, link, logger):
        self.board = PipeBoard(logger)
        self.host = regs.Host(PipeAxil(link), PipeDut())
        link.board = self.board


class PipeTest:
    """Runs a quick-set test with the lanes, host port and streams served by the gate bench."""

    logger = logging.getLogger("gate-top")

    def item(self, lane, wire, idle_after=0):
        return PipeLaneItem(lane, wire, idle_after)

    async def send(self, items, wait=True):
        if not wait:
            raise BenchError("a send that does not wait is not supported on the gate bench")
        queues = [[item for item in items if item.lane == lane] for lane in range(LANES)]
        while any(queues):
            batch = [queue.pop(0) for queue in queues if queue]
            for item in batch:
                self.env.board.frame(item)
            starts = self.link.send_frames([(item.lane, item.wire.data, item.wire.mac_error) for item in batch])
            for item in batch:
                item.start_cycle = starts[item.lane]
                item.sent_cycle = self.link.cycle
        return []


def patch_waits(link):
    """Points the cycle count and the clock waits of the top-level bench at the pipe."""

    async def clock_cycles(clock, cycles):
        link.run(cycles)

    for module in (bench, regs, steps, test_top):
        if hasattr(module, "ClockCycles"):
            module.ClockCycles = clock_cycles
    for module in (bench, env, test_top):
        module.cycle_now = lambda: link.cycle


def run_coroutine(coroutine):
    """Runs a test coroutine whose waits all go through the pipe, so it never suspends."""
    try:
        trigger = coroutine.send(None)
    except StopIteration as stop:
        return stop.value
    coroutine.close()
    raise BenchError(f"the test waited on {trigger!r}, which the gate bench cannot serve")


def run_test(name, link, logger):
    test_class = getattr(test_top, name, None)
    if not isinstance(test_class, type) or not issubclass(test_class, bench.TopTest):
        raise BenchError(f"{name} is not a test of the quick set")
    # Build the test without the UVM phases, which need the cocotb scheduler
    runner = type(f"Pipe{name}", (PipeTest, test_class), {})
    test = object.__new__(runner)
    test.link = link
    test.env = PipeEnv(link, logger)
    test.dut = test.env.host.dut
    test.pending = []
    test.watchdog = Progress()
    test.env.board.watchdog = test.watchdog

    # Reset with the same check as the cocotb bench
    control = link.reset(8)
    if control != "0" * len(control):
        raise BenchError(f"ready and valid outputs {control} while rst_n is low")
    test.say(f"test {name} starts")

    run_coroutine(test.scenario())
    errors = run_coroutine(test.final_checks())
    if errors:
        raise BenchError(f"{len(errors)} errors, first: {errors[0]}")
    if link.cycle > test.cycle_budget:
        raise BenchError(f"cycle budget of {test.cycle_budget} exhausted")
    test.say("passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="LatencyTest")
    parser.add_argument("--folder", type=Path, required=True)
    parser.add_argument("--wall", type=int, default=3600, help="wall-clock limit in seconds")
    parser.add_argument("command", nargs=argparse.REMAINDER, help="simulator command, after --")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no simulator command")

    logging.basicConfig(level=logging.INFO, format="%(name)s: %(message)s", stream=sys.stdout)
    for name in ("cocotb", "pyuvm"):
        logging.getLogger(name).setLevel(logging.WARNING)
    logger = logging.getLogger("gate-top")

    args.folder.mkdir(parents=True, exist_ok=True)
    started = time.time()
    link = Link(args.folder, command, args.wall)
    patch_waits(link)
    logger.info(f"{args.test}: simulator started, waiting for the bench")
    try:
        run_test(args.test, link, logger)
        link.finish()
    except Exception as error:
        logger.error(f"{args.test} FAIL: {type(error).__name__}: {error}")
        logger.info(f"{time.time() - started:.0f} s, simulator log in {args.folder / 'sim.log'}")
        return 1
    finally:
        link.close()
    logger.info(f"{args.test} PASS in {time.time() - started:.0f} s, {link.cycle} cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
