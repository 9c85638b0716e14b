"""AXI4-Lite manager read half that issues single-word reads at any address."""

from typing import Optional, Tuple

from cocotb.triggers import Event
from cocotbext.axi.axil_master import (AxiLiteMasterRead, AxiLiteReadCmd, AxiLiteReadResp,
                                       AxiLiteReadRespCmd)
from cocotbext.axi.constants import AxiProt, AxiResp


class AmpAxilRead(AxiLiteMasterRead):
    """cocotbext-axi AxiLiteMasterRead for register tests.

    ``read_word`` sends exactly one AR (the address as given, aligned or not) and returns the
    whole 32-bit RDATA with RRESP, or None when a reset flushed the access.
    """

    async def read_word(self, address: int,
                        prot: AxiProt = AxiProt.NONSECURE) -> Optional[Tuple[int, int]]:
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        await self.read_command_queue.put(AxiLiteReadCmd(address, 4, prot, event))
        await event.wait()
        if event.data is None:
            return None
        return int.from_bytes(event.data.data, "little"), int(event.data.resp)

    async def _process_read(self):
        while True:
            cmd = await self.read_command_queue.get()
            self.current_read_command = cmd
            resp_cmd = AxiLiteReadRespCmd(cmd.address, cmd.length, 1, cmd.prot, cmd.event)
            await self.int_read_resp_command_queue.put(resp_cmd)
            ar = self.ar_channel._transaction_obj()
            ar.araddr = cmd.address
            ar.arprot = cmd.prot
            await self.ar_channel.send(ar)
            self.current_read_command = None

    async def _process_read_resp(self):
        while True:
            cmd = await self.int_read_resp_command_queue.get()
            self.current_read_resp_command = cmd
            r = await self.r_channel.recv()
            data = int(r.rdata).to_bytes(4, "little")
            resp = AxiResp(int(getattr(r, "rresp", AxiResp.OKAY)))
            cmd.event.set(AxiLiteReadResp(cmd.address, data, resp))
            self.current_read_resp_command = None
            self.in_flight_operations -= 1
            if self.in_flight_operations == 0:
                self._idle.set()
