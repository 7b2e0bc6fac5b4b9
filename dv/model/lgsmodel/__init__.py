from . import crc, csum, encoder, phv, parser, stage, deparser, ingress, exact
from .calls import Calls, Firmware, Recorder
from .controller import Controller
from .deparser import Egress, TxUser
from .model import Call, Expect, Model, Packet
