# Port binding for the bus drivers

from cocotb_bus.bus import Bus
from cocotbext.apb import ApbBus
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiAWBus,
    AxiBBus,
    AxiRBus,
    AxiWBus,
)

APB_SIGNALS = ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "prdata", "pready", "pslverr"]


def port_name(dut, group, signal):
    """Name of a top-level port, which carries an i_ or o_ prefix by direction."""
    for direction in ("i", "o"):
        name = f"{direction}_{group}_{signal}"
        if hasattr(dut, name):
            return name
    return None


def _channel(cls, dut, group):
    signals = {}
    for signal in cls._signals:
        name = port_name(dut, group, signal)
        if name is None:
            raise AttributeError(f"no port for {group} {signal}")
        signals[signal] = name
    optional = {}
    for signal in cls._optional_signals:
        name = port_name(dut, group, signal)
        if name is not None:
            optional[signal] = name
    bus = cls.__new__(cls)
    Bus.__init__(bus, dut, None, signals, optional_signals=optional)
    bus._name = f"{group}_{cls.__name__[3:-3].lower()}"
    return bus


def axi_bus(dut, group):
    """AXI bus object for cocotbext-axi over the i_<group>_*/o_<group>_* ports."""
    return AxiBus.from_channels(
        _channel(AxiAWBus, dut, group),
        _channel(AxiWBus, dut, group),
        _channel(AxiBBus, dut, group),
        _channel(AxiARBus, dut, group),
        _channel(AxiRBus, dut, group),
    )


def apb_bus(dut, group="apb"):
    signals = {signal: port_name(dut, group, signal) for signal in APB_SIGNALS}
    missing = [signal for signal, name in signals.items() if name is None]
    if missing:
        raise AttributeError(f"no APB port for {', '.join(missing)}")
    required = {s: signals[s] for s in ("psel", "pwrite", "paddr", "pwdata", "pready", "prdata")}
    optional = {s: n for s, n in signals.items() if s not in required}
    return ApbBus(dut, None, signals=required, optional_signals=optional)
