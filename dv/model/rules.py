import re
from pathlib import Path

from env.tlp import decode, enabled_bytes, payload

RCB = 64
READ_BLOCK = 128          # a tag covers at most one 128-byte-aligned block
READ_PIECE = 256          # inbound reads are cut here toward AXI
PAGE = 4096


def mps_bytes(code):
    return 128 << code


def contiguous(enables):
    return enables in (0x1, 0x3, 0x7, 0xF, 0x2, 0x6, 0xE, 0x4, 0xC, 0x8)


def byte_enable_errors(header):
    """Byte enable rules of the base specification for a memory request."""
    errors = []
    length = header.length or 1024
    if length == 1:
        if header.last_be:
            errors.append("last BE must be zero for a one-DW request")
        return errors
    if not header.first_be or not header.last_be:
        errors.append("first and last BE must be non-zero beyond one DW")
        return errors
    qw_aligned_two = length == 2 and header.address % 8 == 0
    if not qw_aligned_two:
        if not contiguous(header.first_be) or not (header.first_be & 0x8):
            errors.append(f"first BE {header.first_be:x} must run to the top byte")
        if not contiguous(header.last_be) or not (header.last_be & 0x1):
            errors.append(f"last BE {header.last_be:x} must start at byte 0")
    return errors


def request_span(header):
    length = header.length or 1024
    return header.address, header.address + 4 * length


def check_memory_write(tlp, mps_code):
    header = decode(tlp)
    errors = byte_enable_errors(header)
    start, end = request_span(header)
    if 4 * header.payload_dw > mps_bytes(mps_code):
        errors.append(f"payload {4 * header.payload_dw} B above MPS {mps_bytes(mps_code)}")
    if start // PAGE != (end - 1) // PAGE:
        errors.append(f"write {start:x}..{end:x} crosses 4 KB")
    if len(payload(tlp)) != 4 * header.payload_dw:
        errors.append("payload shorter than Length")
    if (header.address >> 32) == 0 and header.fmt_type & 0x20:
        errors.append("64-bit header for an address below 4 GB")
    return errors


def check_memory_read(tlp, block=READ_BLOCK):
    header = decode(tlp)
    errors = byte_enable_errors(header)
    start, end = request_span(header)
    if start // block != (end - 1) // block:
        errors.append(f"read {start:x}..{end:x} crosses a {block}-byte block")
    if (header.address >> 32) == 0 and header.fmt_type & 0x20:
        errors.append("64-bit header for an address below 4 GB")
    return errors


def read_bytes_wanted(header):
    """Byte addresses a memory read asks for, from its address and enables."""
    length = header.length or 1024
    wanted = []
    for index in range(length):
        if length == 1:
            enables = header.first_be
        elif index == 0:
            enables = header.first_be
        elif index == length - 1:
            enables = header.last_be
        else:
            enables = 0xF
        wanted += [header.address + 4 * index + lane for lane in range(4) if enables >> lane & 1]
    return wanted


def check_completions(request_tlp, completions, mps_code, memory):
    """Check the completions the root port sent for one device read.

    memory maps a byte address to its value in host memory.
    """
    request = decode(request_tlp)
    errors = []
    length = request.length or 1024
    first_offset = (request.first_be & -request.first_be).bit_length() - 1 if request.first_be else 0
    first_byte = request.address + first_offset
    if length == 1:
        top = request.first_be.bit_length() - 1
        byte_count = top - first_offset + 1 if request.first_be else 1
    else:
        byte_count = request.address + 4 * (length - 1) + request.last_be.bit_length() - first_byte
    remaining = byte_count
    address = first_byte
    for index, tlp in enumerate(completions):
        header = decode(tlp)
        if not header.is_cpl:
            errors.append(f"completion {index} is not a completion")
            continue
        if header.tag != request.tag or header.requester_id != request.requester_id:
            errors.append(f"completion {index} tag {header.tag:x} rid {header.requester_id:04x} "
                          f"for request tag {request.tag:x} rid {request.requester_id:04x}")
        if header.status != 0:
            errors.append(f"completion {index} status {header.status}")
            continue
        if header.byte_count != remaining:
            errors.append(f"completion {index} byte count {header.byte_count}, expected {remaining}")
        if header.lower_address != address & 0x7F:
            errors.append(f"completion {index} lower address {header.lower_address:x}, "
                          f"expected {address & 0x7F:x}")
        data = payload(tlp)
        if 4 * header.payload_dw > mps_bytes(mps_code):
            errors.append(f"completion {index} payload above MPS")
        dw_start = address & ~3
        dw_end = dw_start + 4 * header.payload_dw
        chunk = min(remaining, dw_end - address)
        last = chunk == remaining
        if not last and dw_end % RCB:
            errors.append(f"completion {index} ends at {dw_end:x}, not on the 64-byte RCB")
        for offset in range(chunk):
            expected = memory.get(address + offset, 0)
            got = data[(address & 3) + offset]
            if got != expected:
                errors.append(f"completion {index} byte {address + offset:x}: {got:02x} != {expected:02x}")
                break
        address += chunk
        remaining -= chunk
    if remaining:
        errors.append(f"{remaining} bytes never completed")
    return errors


def split_inbound_read(address, size):
    """AXI read pieces toward the host: cut at 256-byte-aligned addresses."""
    pieces = []
    end = address + size
    while address < end:
        cut = min(end, (address // READ_PIECE + 1) * READ_PIECE)
        pieces.append((address, cut - address))
        address = cut
    return pieces


def write_bytes(tlp):
    return enabled_bytes(tlp)


# FLOW CONTROL
HDR_FIELD = 256
DATA_FIELD = 4096
DATA_CREDIT_BYTES = 16
UNSCALED_HDR_LIMIT = 127
UNSCALED_DATA_LIMIT = 2047
RING_LINE_CREDITS = 4           # one 64-byte ring line
NP_DATA_CREDITS = 16
PAYLOAD_SIZES = (128, 256, 512, 1024, 2048, 4096)
DEVICE_CAP_FIXED = 0x00008FE0   # Device Capabilities less Max_Payload_Size Supported


def beyond_credits(arrivals, updates, advertised):
    """Indices of the TLPs of one class that arrive past the receiver's credits.

    arrivals holds (cycle, header credits, data credits) of every TLP of the
    class in order, updates the (cycle, header field, data field) of every
    UpdateFC the receiver sent for it, and advertised its InitFC pair. This is
    the receiver overflow check of the PCI Express Base Specification,
    Revision 5.0, section 2.6.1.2: every TLP adds to CREDITS_RECEIVED, and a
    TLP overflows when CREDITS_ALLOCATED less CREDITS_RECEIVED, modulo the
    field, is half the field or more. CREDITS_ALLOCATED is the InitFC value,
    then the field of the last UpdateFC sent before the TLP arrived.
    """
    allocated = list(advertised)
    infinite = [advertised[0] == 0, advertised[1] == 0]
    received = [0, 0]
    pending = sorted(updates)
    beyond = []
    for index, (cycle, hdr, data) in enumerate(arrivals):
        while pending and pending[0][0] <= cycle:
            _, allocated[0], allocated[1] = pending.pop(0)
        received[0] = (received[0] + hdr) % HDR_FIELD
        received[1] = (received[1] + data) % DATA_FIELD
        over_hdr = not infinite[0] and (allocated[0] - received[0]) % HDR_FIELD >= HDR_FIELD // 2
        over_data = not infinite[1] and (allocated[1] - received[1]) % DATA_FIELD >= DATA_FIELD // 2
        if over_hdr or over_data:
            beyond.append(index)
    return beyond


# CONFIGURATIONS
PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "lrc_pkg.sv"


def named_config(name, path=PACKAGE):
    """Fields of one named lrc_config_t of the package, by name."""
    text = Path(path).read_text()
    match = re.search(rf"localparam\s+lrc_config_t\s+{name}\s*=\s*'\{{(.*?)\}};", text, re.S)
    if match is None:
        raise ValueError(f"{name} not found in {path}")
    fields = {}
    for item in match.group(1).split(","):
        key, _, value = item.partition(":")
        fields[key.strip()] = int(value.strip().replace("_", ""), 0)
    return fields


def posted_data_credits(config):
    """Posted data credits of InitFC: the posted ring in 16-byte units less one ring line, capped."""
    return min(UNSCALED_DATA_LIMIT, config["posted_ring_bytes"] // DATA_CREDIT_BYTES - RING_LINE_CREDITS)


def max_payload_supported(config):
    """Largest Max_Payload_Size that the advertised posted data credits cover, in bytes, or None."""
    room = posted_data_credits(config) * DATA_CREDIT_BYTES
    fitting = [size for size in PAYLOAD_SIZES if size <= room]
    return fitting[-1] if fitting else None


def payload_code(size):
    """Max_Payload_Size field of a payload size in bytes."""
    return PAYLOAD_SIZES.index(size)


def device_capabilities(config):
    return DEVICE_CAP_FIXED | payload_code(max_payload_supported(config))


def expected_initfc(config):
    """InitFC (header, data) per class, with zero for infinite."""
    return {"P": (min(UNSCALED_HDR_LIMIT, config["p_hdr_depth"]), posted_data_credits(config)),
            "NP": (min(UNSCALED_HDR_LIMIT, config["np_hdr_depth"]), NP_DATA_CREDITS),
            "CPL": (0, 0)}


def initfc_fit_errors(initfc, config):
    """Advertised credits against the buffers of a configuration.

    Header credits may not pass the receive header queue. Posted data
    credits leave one line of the posted ring free and must cover
    Max_Payload_Size Supported. Completions are advertised infinite because
    the completion ring is reserved before each read issues.
    """
    errors = []
    for fc_class, depth in (("P", config["p_hdr_depth"]), ("NP", config["np_hdr_depth"])):
        hdr, _ = initfc.get(fc_class, (None, None))
        if hdr is None:
            errors.append(f"no InitFC for {fc_class}")
        elif not 0 < hdr <= min(depth, UNSCALED_HDR_LIMIT):
            errors.append(f"{fc_class} header credits {hdr} do not fit the {depth}-entry header queue")
    _, p_data = initfc.get("P", (0, 0))
    wanted = posted_data_credits(config)
    if p_data != wanted:
        errors.append(f"P data credits {p_data}, expected {wanted} for the "
                      f"{config['posted_ring_bytes']}-byte posted ring")
    supported = max_payload_supported(config)
    if supported is None or p_data * DATA_CREDIT_BYTES < supported:
        errors.append(f"P data credits {p_data} do not cover Max_Payload_Size Supported {supported}")
    if initfc.get("CPL") != (0, 0):
        errors.append(f"completion credits {initfc.get('CPL')}, expected infinite")
    return errors


# ERROR REPORTING
DEVCTL_COR_REPORT = 0x1
DEVCTL_NONFATAL_REPORT = 0x2
DEVCTL_FATAL_REPORT = 0x4
COMMAND_SERR_EN = 0x100
ROOT_COR, ROOT_MULTI_COR, ROOT_UNCOR, ROOT_MULTI_UNCOR = 0x01, 0x02, 0x04, 0x08
ROOT_FIRST_FATAL, ROOT_NONFATAL, ROOT_FATAL = 0x10, 0x20, 0x40


def own_error_message(severity, command, device_control):
    """Message that an error the root port detects itself signals, or None.

    severity is correctable, nonfatal or fatal. As in the PCI Express Base
    Specification, Revision 5.0, section 6.2.6, SERR# Enable in the Command
    register enables the uncorrectable messages beside the Device Control
    reporting enables, and correctable messages follow Device Control alone.
    """
    if severity == "correctable":
        return "ERR_COR" if device_control & DEVCTL_COR_REPORT else None
    enable = DEVCTL_FATAL_REPORT if severity == "fatal" else DEVCTL_NONFATAL_REPORT
    if device_control & enable or command & COMMAND_SERR_EN:
        return "ERR_FATAL" if severity == "fatal" else "ERR_NONFATAL"
    return None


def root_error_status(messages):
    """ROOT_ERR_STATUS after a sequence of error messages from a clear register."""
    status = 0
    for message in messages:
        if message is None:
            continue
        if message == "ERR_COR":
            status |= ROOT_MULTI_COR if status & ROOT_COR else ROOT_COR
            continue
        if status & ROOT_UNCOR:
            status |= ROOT_MULTI_UNCOR
        else:
            status |= ROOT_UNCOR | (ROOT_FIRST_FATAL if message == "ERR_FATAL" else 0)
        status |= ROOT_FATAL if message == "ERR_FATAL" else ROOT_NONFATAL
    return status
