"""Transaction-level reference model of Apiary-NTT."""

from .arith import OperandError
from .block import Block
from .memory import AmbiguousTest
from .scenario import Scenario

__all__ = ["AmbiguousTest", "Block", "OperandError", "Scenario"]
