"""Cases of the control-plane testbench

The control-plane testbench (dv/unit/ctrl) builds its own register and bus
traffic and computes its expected records from the interface specification,
written apart from the RTL. It takes the case from the name of its vector
folder, so each case writes a note of its name here. The image cases also
get one dual and one release 1.0 image with the tables the model reads from
them, which the testbench loads and compares besides its own expectation.
"""

import os
import random

from . import control, pack

P = pack.param

# Cases that load the model's images
MODEL_IMAGE_CASES = ("dual_image_load", "single_image_load")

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
    "abort_clears": "aborts at random points of traffic, each ABORTED job after its lookup clears its track slot",
    "track_reset": "reset in mid-traffic with every tracking field set, then the tracking reset values",
    "dual_image_load": "8,448-byte dual images load and both calibration tables read back",
    "single_image_load": "a release 1.0 image of 4,352 bytes loads into a single bank and nothing past it is read",
    "dual_load_error": "a bus error in the polarization 1 table fails the load and its commit",
    "commit_mode_change": "commits between single and dual banks with jobs in flight, records carry DUAL of their own bank",
    "record_flags": "DUAL and REF_OUTSIDE in solved, error and ABORTED records",
    "slow_read_data": "loads whose read data waits until the first half is requested, single, dual and a bad dual control word",
}


def model_image(generator, dual):
    """Random bank image with a good control word: 8,448 bytes with DUAL set, 4,352 without."""
    length = P("IMG_DUAL_BYTES") if dual else P("IMG_BYTES")
    image = bytearray(generator.getrandbits(8) for _ in range(length))
    word = int.from_bytes(image[0:8], "little")
    word &= ~(0xF | (0x1F << 8) | (1 << P("IMG_DUAL_BIT")))
    word |= generator.randint(P("SWEEP_MIN"), P("SWEEP_MAX")) | (generator.randint(1, 30) << 8)
    word |= dual << P("IMG_DUAL_BIT")
    image[0:8] = word.to_bytes(8, "little")
    return bytes(image)


def write_model_image(out_dir, name, image):
    """Write an image as 64-bit words, and the bank tables the model reads from it."""
    tab, cal, ok = control.image_tables(image)
    if not ok:
        raise ValueError("model image %s has a bad control word" % name)
    with open(os.path.join(out_dir, name + "_image.hex"), "w") as handle:
        for offset in range(0, len(image), 8):
            handle.write("%016x\n" % int.from_bytes(image[offset:offset + 8], "little"))
    pack.write_hex(os.path.join(out_dir, name + "_tab.hex"), "sdw_bank_tab_t", [tab])
    pack.write_hex(os.path.join(out_dir, name + "_dual.hex"), "sdw_bank_dual_t", [control.image_dual_table(image)])
    pack.write_hex(os.path.join(out_dir, name + "_cal.hex"), "sdw_cal_coef_t", [{"i": i, "q": q} for i, q in cal])


def write(case, out_dir, seed):
    """Write the case note the testbench reads its name from, and the model images of the image cases."""
    if case not in CASES:
        raise KeyError(case)
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "case.txt"), "w") as handle:
        handle.write("%s %s\n" % (case, seed))
    if case in MODEL_IMAGE_CASES:
        generator = random.Random("vectors_ctrl %s %s" % (case, seed))
        write_model_image(out_dir, "dual", model_image(generator, 1))
        write_model_image(out_dir, "single", model_image(generator, 0))
