s/^  case PH_IDLE, PH_LINK, PH_LINK_WRITE:$/  case PH_LINK_WRITE:\n    return txn.link_op != RQ_EVICT_CLEAN;\n  case PH_IDLE, PH_LINK:/
