# =============================================================================
# pjt_apb_pins.py : pin-level APB requester of the three testbenches
# =============================================================================
from cocotb.triggers import Event

from pjt_bdt_tb.agents import resolve

APB_PINS = ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot")
READ_PWDATA = (0x12345678, 0x9ABCDEF0)


def changing_pwdata(index):
    """PWDATA of a read, new in every cycle of the transfer."""
    if index < len(READ_PWDATA):
        return READ_PWDATA[index]
    return (0x0F1E2D3C * index) & 0xFFFFFFFF


class Transfer:
    """One APB transfer, with PWDATA of a read given per cycle of the transfer."""

    def __init__(self, write, addr, data=0, strobe=0xF, read_pwdata=None, label=""):
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.read_pwdata = read_pwdata
        self.label = label or f"{'write' if write else 'read'} {addr:#06x}"
        self.setup = None
        self.ready = None
        self.prdata = None
        self.pslverr = None
        self.unknown = False
        self.pwdata_seen = []
        self.done = Event()

    def pwdata(self, index):
        """PWDATA in cycle index of the transfer, 0 being the setup cycle."""
        if self.write:
            return self.data
        return self.read_pwdata(index) if self.read_pwdata else 0

    @property
    def waits(self):
        return None if self.ready is None else self.ready - self.setup - 1

    def errors(self, slverr, data, waits=1):
        """Mismatches of the response, and a read whose PWDATA did not change in every cycle."""
        found = []
        seen = self.pwdata_seen
        if self.read_pwdata and len(set(seen)) != len(seen):
            shown = " ".join(f"{value:#x}" for value in seen)
            found.append(f"stimulus: {self.label} held PWDATA from one cycle to the next, {shown}")
        if self.waits != waits:
            found.append(f"{self.label}: {self.waits} wait states, expected {waits}")
        if self.unknown:
            found.append(f"{self.label}: unknown bits on apb_prdata or apb_pslverr")
        if self.pslverr != slverr:
            found.append(f"{self.label}: PSLVERR {self.pslverr}, expected {slverr}")
        if data is not None and self.prdata != data:
            found.append(f"{self.label}: read {self.prdata:#010x}, expected {data:#010x}")
        return found


class PinRequester:
    """APB requester that sets every bus pin itself, cycle by cycle, from a timebase's hooks.

    The timebase calls drive(cycle) after the edge that starts a cycle and
    sample(cycle) in the read-only phase of the same cycle.
    """

    def __init__(self, dut, timebase, limit=64):
        self.dut = dut
        self.limit = limit
        self.pending = []
        self.active = None
        timebase.drive_hooks.append(self.drive)
        timebase.sample_hooks.append(self.sample)

    async def run(self, transfer):
        self.pending.append(transfer)
        await transfer.done.wait()
        if transfer.ready is None:
            raise AssertionError(f"{transfer.label}: set up in cycle {transfer.setup}, apb_pready still low "
                                 f"{self.limit} cycles later")
        return transfer

    def drive(self, cycle):
        dut = self.dut
        if self.active is None and self.pending:
            self.active = self.pending.pop(0)
            self.active.setup = cycle
        transfer = self.active
        if transfer is None:
            for name in APB_PINS:
                getattr(dut, name).value = 0
            return
        index = cycle - transfer.setup
        dut.apb_psel.value = 1
        dut.apb_penable.value = int(index > 0)
        dut.apb_pwrite.value = int(transfer.write)
        dut.apb_paddr.value = transfer.addr
        dut.apb_pwdata.value = transfer.pwdata(index)
        dut.apb_pstrb.value = transfer.strobe if transfer.write else 0
        dut.apb_pprot.value = 0

    def sample(self, cycle):
        transfer = self.active
        if transfer is None:
            return
        transfer.pwdata_seen.append(resolve(self.dut.apb_pwdata)[0])
        if cycle == transfer.setup:
            return
        ready, _ = resolve(self.dut.apb_pready)
        if ready:
            transfer.ready = cycle
            transfer.prdata, data_unknown = resolve(self.dut.apb_prdata)
            transfer.pslverr, error_unknown = resolve(self.dut.apb_pslverr)
            transfer.unknown = data_unknown or error_unknown
        elif cycle - transfer.setup < self.limit:
            return
        self.active = None
        transfer.done.set()


def start_requester(dut, timebase, inputs, in_reset):
    """Idle inputs and bus, rst_n from in_reset(cycle), and a requester on the timebase."""
    for name in inputs + APB_PINS:
        getattr(dut, name).value = 0

    def reset(cycle):
        dut.rst_n.value = int(not in_reset(cycle))

    timebase.drive_hooks.append(reset)
    return PinRequester(dut, timebase)


async def read_with_changing_pwdata(bus, written, expected, unmapped, name=hex):
    """Write the registers of written, read those of expected with PWDATA new in every cycle, then
    read them again with PWDATA held, and return every mismatch.

    expected maps an address to its value and wait states, and unmapped is an
    address outside the map, which must read zero with PSLVERR.
    """
    errors = []
    for addr, value in written.items():
        transfer = await bus.run(Transfer(True, addr, value, label=f"write {name(addr)}"))
        errors += transfer.errors(0, None)

    for addr, (value, waits) in expected.items():
        transfer = await bus.run(Transfer(False, addr, read_pwdata=changing_pwdata,
                                          label=f"read {name(addr)} with changing PWDATA"))
        errors += transfer.errors(0, value, waits)
    transfer = await bus.run(Transfer(False, unmapped, read_pwdata=changing_pwdata,
                                      label=f"read of unmapped {unmapped:#06x} with changing PWDATA"))
    errors += transfer.errors(1, 0)

    for addr, (value, waits) in expected.items():
        transfer = await bus.run(Transfer(False, addr, label=f"read-back of {name(addr)}"))
        errors += transfer.errors(0, value, waits)
    return errors
