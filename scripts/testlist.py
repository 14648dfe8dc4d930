"""Test lists: one run a line, the test name, its seed and top parameters as NAME=VALUE."""


def read_list(path):
    runs = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                runs.append((words[0], words[1], tuple(words[2:])))
    return runs


def plusargs(test, extra, param_fmt):
    words = [f"+test={test}"]
    for word in extra:
        if "=" in word and not word.startswith("+"):
            param, value = word.split("=", 1)
            words.append(param_fmt.format(name=param, value=value))
        else:
            words.append(word)
    return " ".join(words)
