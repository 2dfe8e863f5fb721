# ==========================================================================
# kx_totals.awk : workload figures summed over the kernels
# ==========================================================================

function add(pass,    i, pair) {
    for (i = 3; i <= NF; i++)
        if (split($i, pair, "=") == 2)
            total[pass, pair[1]] += pair[2]
}

function ratio(num, den) {
    return den > 0 ? sprintf("%.4f", num / den) : "none"
}

/^FIGURE workload_/ && / pass=loop / {
    runs["loop"]++
    add("loop")
}

/^FIGURE workload_/ && / pass=gshare / {
    runs["gshare"]++
    add("gshare")
}

/^FIGURE workload_/ && / pass=causes / {
    runs["causes"]++
    add("causes")
    if (!keys)
        for (i = 5; i <= NF; i++)
            if (split($i, pair, "=") == 2)
                key[++keys] = pair[1]
}

END {
    complete = runs["loop"] == kernels && runs["gshare"] == kernels
    overrides = total["loop", "overrides"]
    correct   = total["loop", "correct"]
    with_loop = total["loop", "exit_mispredicts"]
    alone     = total["gshare", "exit_mispredicts"]

    accuracy = overrides > 0 ? correct / overrides : 0
    met = complete && overrides > 0 && accuracy >= 0.995
    printf "FIGURE workload_total kernels=%d/%d overrides=%d correct=%d override_accuracy=%s target=0.9950 %s\n",
           runs["loop"], kernels, overrides, correct, ratio(correct, overrides), met ? "met" : "missed"

    reduction = alone > 0 ? 1 - with_loop / alone : 0
    met = complete && alone > 0 && reduction >= 0.90
    format = "FIGURE workload_total kernels=%d/%d exits=%d exit_mispredicts_loop=%d exit_mispredicts_gshare=%d"
    format = format " exit_mispredict_reduction=%s target=0.9000 %s\n"
    printf format, runs["gshare"], kernels, total["loop", "exits"], with_loop, alone,
           ratio(alone - with_loop, alone), met ? "met" : "missed"

    line = sprintf("FIGURE workload_total pass=causes kernels=%d/%d exit_mispredicts=%d", runs["causes"], kernels,
                   total["causes", "exit_mispredicts"])
    for (i = 1; i <= keys; i++)
        line = line sprintf(" %s=%d", key[i], total["causes", key[i]])
    print line
}
