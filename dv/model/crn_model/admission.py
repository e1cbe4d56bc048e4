# Line frame admission and drop counts

import dataclasses

RING_RX_LINE = 0
RING_RX_MEM = 1
RING_TX = 2

STATE_DISABLED = 0
STATE_RUNNING = 1
STATE_STOPPING = 2
STATE_STOPPED = 3
STATE_ERROR = 4

INDEX_MASK = 0xFFFF
ROB_PER_RING = 32


@dataclasses.dataclass
class RingView:
    """What the admission rule sees of one ring when a frame's first beat arrives."""
    kind: int = RING_RX_LINE
    state: int = STATE_DISABLED
    producer: int = 0
    consumer: int = 0
    jobs_in_flight: int = 0

    def posted(self):
        # A descriptor counts from the PRODUCER write, fetched or not
        return (self.producer - self.consumer) & INDEX_MASK

    def rob_free(self):
        return ROB_PER_RING - self.jobs_in_flight


def line_admission(ring, cores_in_service):
    """Return (accepted, reason) for a line frame whose first beat meets this ring state.

    The only reasons for a drop are those of the specification: the ring is not
    RX_LINE, not RUNNING, has no posted descriptor or no free reorder entry, or
    no core is in service. A posted descriptor that the block has not fetched
    yet is no reason; the frame then waits with rx_tready low.
    """
    if ring.kind != RING_RX_LINE:
        return False, "ring type"
    if ring.state != STATE_RUNNING:
        return False, "ring not running"
    if ring.posted() == 0:
        return False, "no posted descriptor"
    if ring.rob_free() <= 0:
        return False, "no free reorder entry"
    if cores_in_service == 0:
        return False, "no core in service"
    return True, ""


class AdmissionModel:
    """Ring states as software sets them, and the drop count of every ring."""

    def __init__(self, rings=8, cores_in_service=4):
        self.rings = [RingView() for _ in range(rings)]
        self.cores_in_service = cores_in_service
        self.drops = [0] * rings

    def configure(self, ring, kind, running=True):
        view = self.rings[ring]
        view.kind = kind
        view.state = STATE_RUNNING if running else STATE_STOPPED

    def post(self, ring, count=1):
        view = self.rings[ring]
        view.producer = (view.producer + count) & INDEX_MASK

    def complete(self, ring, count=1):
        self.rings[ring].jobs_in_flight -= count

    def frame(self, ring):
        """Apply the rule to one frame and consume a descriptor if it is accepted."""
        view = self.rings[ring]
        accepted, reason = line_admission(view, self.cores_in_service)
        if accepted:
            view.consumer = (view.consumer + 1) & INDEX_MASK
            view.jobs_in_flight += 1
        else:
            self.drops[ring] += 1
        return accepted, reason
