A phase belongs to the rail that PHASE_MAP gives (rail 0 in a one-rail
build). When a rail starts (``prot_run`` rises), every phase of the rail with
its PHASE_EN bit set becomes active at once, with no ramp. While the rail
runs, a phase whose PHASE_EN bit is set ramps in, and a phase whose bit is
cleared becomes inactive at once. When the rail stops, all its phases become
inactive. ``phm_count`` is the number of active phases of the rail, ramping
phases included.

**Interleave.** The j-th active phase of a rail, counting from the lowest
index and from zero, has the target offset
``(j * P * RECIP[n]) >> 16``, where n is the rail's active count, P the
rail's period in use and ``RECIP[n] = round(2^16 / n)``. At each of the
rail's period starts, every active phase's offset moves towards its target
by at most PHM_CTRL's step. A phase that becomes active takes its target
offset at once. Offsets stay below P.

**Ramp-in.** A ramping phase's scale starts at 1 and steps by 1 every
``max(1, floor(L / 16))`` periods, L being PHM_CTRL's ramp-in length. At 16
the ramp ends. A ramping phase runs in diode emulation.

Automatic add and shed from the rail's current belong to a later release.
