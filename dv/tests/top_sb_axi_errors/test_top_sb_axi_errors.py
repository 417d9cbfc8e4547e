# =============================================================================
# test_top_sb_axi_errors.py : the AXI error tests with compressed soft buffers
# =============================================================================

from tb import recovery
from tb.sb_errors import SB_4, SB_6

# Every job of the AXI error tests takes one of these by its seed, and a
# retransmission keeps the format of the TB's first transmission
recovery.FORMATS = [(fmt, shift) for fmt in (SB_6, SB_4) for shift in range(4)]

from top_axi_errors.test_top_axi_errors import (  # noqa: E402
    descriptor_read_error_then_resume, descriptor_read_error_then_skip,
    errors_of_every_class_together, payload_write_error, prefetch_read_error,
    record_write_error, write_back_error)

__all__ = ["descriptor_read_error_then_resume", "descriptor_read_error_then_skip",
           "prefetch_read_error", "write_back_error", "payload_write_error", "record_write_error",
           "errors_of_every_class_together"]
