from .bv_model import BvModel, EnqOp, RelOp, Response, Verdict

__all__ = ["BvModel", "EnqOp", "RelOp", "Response", "Verdict"]
