"""Cases of the control-plane testbench

The control-plane testbench (dv/unit/ctrl) builds its own register and bus
traffic and computes its expected records from the interface specification,
written apart from the RTL. It takes the case from the name of its vector
folder, so each case writes only a note of its name here.
"""

import os

CASES = {
    "load_commit_epoch": "twelve loads and commits, records carry the epoch and bank of their packet",
    "commit_refused": "commits of banks that are not ready are refused with COMMIT_ERR",
    "pending_commit_lock": "a load of a bank whose commit waits for the packet boundary is refused",
    "ring_full_stall": "a small ring with slow software stalls the writer without loss",
    "tail_refused": "TAIL writes past HEAD end with PSLVERR",
    "drop_mode": "a full ring in drop mode drops and counts records",
    "write_error": "an error response halts the writer until the error is cleared",
    "abort_burst": "abort during a record burst completes the burst and aborts the rest",
    "drain": "DRAIN stops acceptance and raises DRAINED when the table is empty",
    "reset_traffic": "reset in mid-traffic and an access in the first cycle after it",
    "random_mix": "random register, packet and ring traffic",
    "dual_image_load": "8,448-byte dual images load and both calibration tables read back",
    "single_image_load": "a release 1.0 image of 4,352 bytes loads into a single bank and nothing past it is read",
    "dual_load_error": "a bus error in the polarization 1 table fails the load and its commit",
}


def write(case, out_dir, seed):
    """Write the case note the testbench reads its name from."""
    if case not in CASES:
        raise KeyError(case)
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "case.txt"), "w") as handle:
        handle.write("%s %s\n" % (case, seed))
