"""AXI4-Lite manager write half that issues single-word writes with any address and strobes."""

from typing import NamedTuple, Optional

from cocotb.triggers import Event
from cocotbext.axi.axil_master import AxiLiteMasterWrite, AxiLiteWriteRespCmd
from cocotbext.axi.constants import AxiProt


class AmpAxilWriteCmd(NamedTuple):
    address: int
    data: bytes
    prot: AxiProt
    event: Event
    strb: int


class AmpAxilWrite(AxiLiteMasterWrite):
    """cocotbext-axi AxiLiteMasterWrite for register tests.

    ``write_word`` sends exactly one AW (the address as given, aligned or not) and one W beat
    (the 32-bit value and the strobes as given, including partial and zero strobes), and returns
    the B response, or None when a reset flushed the access. ``on_reset`` is called with the
    reset state, for the register agent's bookkeeping.
    """

    def __init__(self, bus, clock, reset, reset_active_level, on_reset=None):
        self._on_reset = on_reset
        super().__init__(bus, clock, reset, reset_active_level)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if self._on_reset is not None:
            self._on_reset(state)

    async def write_word(self, address: int, value: int, strb: int = 0xF,
                         prot: AxiProt = AxiProt.NONSECURE) -> Optional[int]:
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        await self.write_command_queue.put(AmpAxilWriteCmd(address, data, prot, event, strb))
        await event.wait()
        if event.data is None:
            return None
        return int(event.data.resp)

    async def _process_write(self):
        while True:
            cmd = await self.write_command_queue.get()
            self.current_write_command = cmd
            strb = cmd.strb if isinstance(cmd, AmpAxilWriteCmd) else self.strb_mask
            resp_cmd = AxiLiteWriteRespCmd(cmd.address, len(cmd.data), 1, cmd.prot, cmd.event)
            await self.int_write_resp_command_queue.put(resp_cmd)
            aw = self.aw_channel._transaction_obj()
            aw.awaddr = cmd.address
            aw.awprot = cmd.prot
            w = self.w_channel._transaction_obj()
            w.wdata = int.from_bytes(cmd.data[:4].ljust(4, b"\0"), "little")
            w.wstrb = strb
            await self.aw_channel.send(aw)
            await self.w_channel.send(w)
            self.current_write_command = None
