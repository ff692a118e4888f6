"""A small cycle scheduler for generator-based fabric agents."""


class Event:
    def __init__(self):
        self.fired = False
        self.value = None

    def set(self, value=None):
        self.fired = True
        self.value = value


class Scheduler:
    """Runs generators once per cycle. A generator yields a cycle count to sleep,
    an Event to wait for, or a callable to poll until it returns true."""

    def __init__(self):
        self.cycle = 0
        self.tasks = []

    def spawn(self, generator):
        self.tasks.append([generator, 0])
        return generator

    def step(self):
        self.cycle += 1
        running = self.tasks
        self.tasks = []
        for task in running:
            generator, condition = task
            if not self._ready(condition):
                self.tasks.append(task)
                continue
            try:
                task[1] = self._condition(next(generator))
                self.tasks.append(task)
            except StopIteration:
                pass

    def _condition(self, value):
        if isinstance(value, int):
            return self.cycle + max(value, 1)
        return value

    def _ready(self, condition):
        if isinstance(condition, int):
            return self.cycle >= condition
        if isinstance(condition, Event):
            return condition.fired
        return bool(condition())

    def idle(self):
        return not self.tasks

    def kill_all(self):
        self.tasks = []
